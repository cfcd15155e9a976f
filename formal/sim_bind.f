+define+VP_PROPS_BOUND
vp_planner_props.sv
vp_respread_props.sv
vp_gate_out_props.sv
vp_regs_props.sv
vp_sim_bind.sv
