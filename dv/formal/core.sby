[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS btn_pkg.sv btn_core_pkg.sv btn_ram_1p.sv btn_cnu_check.sv btn_cnu.sv btn_core_map.sv btn_core_code.sv btn_core_decision.sv btn_core_col.sv btn_core_channel.sv btn_core_read.sv btn_core_lane.sv btn_core_stage.sv btn_core_turn.sv btn_core_unload.sv btn_core.sv btn_core_formal.sv --top btn_core_formal
prep -top btn_core_formal
cutpoint btn_core_formal/u_core.p4_flip btn_core_formal/u_core.p4_fail_r
prep -top btn_core_formal

[files]
../../rtl/btn_pkg.sv
../../rtl/btn_core_pkg.sv
../../rtl/btn_ram_1p.sv
../../rtl/btn_cnu_check.sv
../../rtl/btn_cnu.sv
../../rtl/btn_core_map.sv
../../rtl/btn_core_code.sv
../../rtl/btn_core_decision.sv
../../rtl/btn_core_col.sv
../../rtl/btn_core_channel.sv
../../rtl/btn_core_read.sv
../../rtl/btn_core_lane.sv
../../rtl/btn_core_stage.sv
../../rtl/btn_core_turn.sv
../../rtl/btn_core_unload.sv
../../rtl/btn_core.sv
btn_core_formal.sv
