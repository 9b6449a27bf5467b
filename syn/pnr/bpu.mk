# With the shared halo, the router left six spacing violations on M4 at the
# pins of one pattern-table macro, where its supply pins hem them in. A wider
# halo moves the macros off that spot.
export MACRO_PLACE_HALO = 6 6

# With 6 um the router still left 15 faults on M4 (10 spacing, 5 end of
# line) at five pins of one pattern-table macro, against the macro's own
# supply pins. The macros are moved as for the MMU, so that their pin edges
# lie between two M5 tracks and clear of the core's straps.
export POST_MACRO_PLACE_TCL = $(REPO_DIR)/syn/pnr/macro_tracks.tcl
