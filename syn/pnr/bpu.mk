# With the shared halo, the router left six spacing violations on M4 at the
# pins of one pattern-table macro, where its supply pins hem them in. A wider
# halo moves the macros off that spot.
export MACRO_PLACE_HALO = 6 6
