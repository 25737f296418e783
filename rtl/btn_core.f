btn_pkg.sv
btn_core_pkg.sv
macros/btn_macro_1p_model.sv
macros/fakeram7_64x256.sv
btn_ram_1p.sv
btn_cnu_check.sv
btn_cnu.sv
btn_core_map.sv
btn_core_code.sv
btn_core_decision.sv
btn_core_col.sv
btn_core_channel.sv
btn_core_read.sv
btn_core_lane.sv
btn_core_stage.sv
btn_core_turn.sv
btn_core_unload.sv
btn_core.sv
