# Wire values and clock alignment for every step of the layout flow
#
# The flow sources this file in place of the platform's wire values
# (LAYER_PARASITICS_FILE), after it has read the design and its SDC, so it
# runs in each step and in the sign-off report. align_virtual_clocks gives the
# virtual input clock the latency of the tree and keeps it there.
source $::env(PLATFORM_DIR)/setRC.tcl
align_virtual_clocks -follow
