# Sixteen register-file macros, eight of them 128x64 for the L2 TLB. The
# router left over a thousand faults at their pin edges where an M5 track
# crossed the pins, so each macro is moved off that spot after placement.
# With that alone three faults stayed at one pin of the L2 TLB, and the
# wider halo of the BPU cleared them.
export POST_MACRO_PLACE_TCL = $(REPO_DIR)/syn/pnr/macro_tracks.tcl
export MACRO_PLACE_HALO     = 6 6
