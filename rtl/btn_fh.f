btn_pkg.sv
btn_core_pkg.sv
btn_enc_pkg.sv
macros/btn_macro_1p_model.sv
macros/btn_macro_1r1w_model.sv
macros/fakeram7_64x256.sv
macros/fakeregfile_64x64.sv
macros/fakeregfile_128x64.sv
btn_ram_1r1w.sv
btn_ram_1p.sv
btn_csr.sv
btn_stat_rmw.sv
btn_stat.sv
btn_ctab_bank.sv
btn_ctab_commit.sv
btn_ctab_mask.sv
btn_ctab.sv
btn_ing_shift.sv
btn_ing_align.sv
btn_mcs_lookup.sv
btn_ing.sv
btn_harq.sv
btn_lbuf_fifo.sv
btn_lbuf.sv
btn_disp.sv
btn_gov.sv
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
btn_rob_free.sv
btn_rob_out.sv
btn_rob_unload.sv
btn_rob.sv
btn_enc_in.sv
btn_enc_acc.sv
btn_enc_par.sv
btn_enc_out.sv
btn_enc.sv
btn_top.sv
btn_fh.sv
