# =============================================================================
# output_flops.ys : output ports driven straight from flops
# =============================================================================

# Run by the elaboration check after read_slang of vp_top. The front-end
# enables, the lines and the interrupt are taken by logic that sees every
# level, not only the value at a clock edge, so no gate may sit between these
# ports and their flops. The ports to the delay-line cells are held to the same
# rule. Each port must have a driver, and every driver must be a flop.

hierarchy -top vp_top
flatten
opt_clean -purge

# -----------------------------------------------------------------------------
# Front-end enables
# -----------------------------------------------------------------------------

select -assert-min 1 w:up_rx_en_o %ci1 w:* %d
select -assert-none w:up_rx_en_o %ci1 w:* %d t:$*dff* %d
select -assert-min 1 w:dn_rx_en_o %ci1 w:* %d
select -assert-none w:dn_rx_en_o %ci1 w:* %d t:$*dff* %d

# -----------------------------------------------------------------------------
# Lines and interrupt
# -----------------------------------------------------------------------------

select -assert-min 1 w:up_tx_o %ci1 w:* %d
select -assert-none w:up_tx_o %ci1 w:* %d t:$*dff* %d
select -assert-min 1 w:dn_tx_o %ci1 w:* %d
select -assert-none w:dn_tx_o %ci1 w:* %d t:$*dff* %d
select -assert-min 1 w:irq_o %ci1 w:* %d
select -assert-none w:irq_o %ci1 w:* %d t:$*dff* %d

# -----------------------------------------------------------------------------
# Delay-line cells
# -----------------------------------------------------------------------------

select -assert-min 1 w:gate_strobe_o %ci1 w:* %d
select -assert-none w:gate_strobe_o %ci1 w:* %d t:$*dff* %d
select -assert-min 1 w:gate_fine_o %ci1 w:* %d
select -assert-none w:gate_fine_o %ci1 w:* %d t:$*dff* %d
select -assert-min 1 w:gate_level_o %ci1 w:* %d
select -assert-none w:gate_level_o %ci1 w:* %d t:$*dff* %d
