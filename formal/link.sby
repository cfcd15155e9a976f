# =============================================================================
# link.sby : frames from the transmitter through the receiver
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 48

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang --no-proc -DFORMAL -DVP_NO_SVA -DVP_NPH=1 -DVP_FINE_W=4 -I . --top vp_link_fv vp_pkg.sv vp_clock_gate_fv.sv vp_fv_reset.sv vp_sync.sv vp_crc16.sv vp_link_tx.sv vp_link_rx.sv vp_link_props.sv vp_link_fv.sv
cover: read_slang --no-proc -DFORMAL -DVP_NO_SVA -DVP_NPH=1 -DVP_FINE_W=4 -I . -G TYPES=4'b0010 --top vp_link_fv vp_pkg.sv vp_clock_gate_fv.sv vp_fv_reset.sv vp_sync.sv vp_crc16.sv vp_link_tx.sv vp_link_rx.sv vp_link_props.sv vp_link_fv.sv
proc -norom
prep -top vp_link_fv

[files]
rtl/vp_config.svh
rtl/vp_assert.svh
rtl/vp_pkg.sv
rtl/vp_sync.sv
rtl/vp_crc16.sv
rtl/vp_link_tx.sv
rtl/vp_link_rx.sv
formal/vp_clock_gate_fv.sv
formal/vp_fv_reset.sv
formal/vp_link_props.sv
formal/vp_link_fv.sv
