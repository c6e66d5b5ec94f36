# ============================================================================
# azr_det_pick.sby : engine choice of the detector dispatch, both builds
# ============================================================================

[tasks]
large
small

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
large: read_slang -D SYNTHESIS -D FORMAL azr_pkg.sv azr_det_pkg.sv azr_det_ideal.sv azr_det_arb.sv azr_det_dispatch.sv azr_det_pick_check.sv --top azr_det_dispatch
small: read_slang -D SYNTHESIS -D FORMAL -D AZR_SMALL azr_pkg.sv azr_det_pkg.sv azr_det_ideal.sv azr_det_arb.sv azr_det_dispatch.sv azr_det_pick_check.sv --top azr_det_dispatch
prep -top azr_det_dispatch

[files]
rtl/azr_pkg.sv
rtl/azr_det_pkg.sv
rtl/azr_det_ideal.sv
rtl/azr_det_arb.sv
rtl/azr_det_dispatch.sv
dv/formal/azr_det_pick_check.sv
