# Sixteen register-file macros, eight of them 128x64 for the L2 TLB. The
# router left over a thousand faults at their pin edges where an M5 track
# crossed the pins, so each macro is moved off that spot after placement.
export POST_MACRO_PLACE_TCL = $(REPO_DIR)/syn/pnr/macro_tracks.tcl
