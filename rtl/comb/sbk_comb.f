rtl/comb/sbk_comb_pkg.sv
rtl/comb/sbk_comb_setup.sv
rtl/comb/sbk_comb_control.sv
rtl/comb/sbk_comb_order.sv
rtl/comb/sbk_comb_planes.sv
rtl/comb/sbk_comb_operands.sv
rtl/comb/sbk_comb_acc_lane.sv
rtl/comb/sbk_comb_stage1.sv
rtl/comb/sbk_comb_slot.sv
rtl/comb/sbk_comb_trial_lane.sv
rtl/comb/sbk_comb_group.sv
rtl/comb/sbk_comb_square.sv
rtl/comb/sbk_comb_float.sv
rtl/comb/sbk_comb_stage2.sv
rtl/comb/sbk_comb_noise.sv
rtl/comb/sbk_comb_full_lane.sv
rtl/comb/sbk_comb_full.sv
rtl/comb/sbk_comb.sv
