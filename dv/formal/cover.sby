[tasks]
rob
disp
ctab
core
stat
lbuf
gov
ingtrx
ingrx2
ingfh
enc

[options]
mode cover
rob: depth 24
disp: depth 16
ctab: depth 12
core: depth 44
stat: depth 12
lbuf: depth 24
gov: depth 4
ingtrx: depth 24
ingrx2: depth 24
ingfh: depth 24
enc: depth 24

[engines]
~lbuf: smtbmc yices
lbuf: smtbmc bitwuzla

[script]
rob: read_slang -D SYNTHESIS -D FORMAL_COVER btn_pkg.sv btn_ram_1r1w.sv btn_rob_free.sv btn_rob_out.sv btn_rob_unload.sv btn_rob.sv btn_rob_formal.sv --top btn_rob_formal -GBUILD=1 -GDEPTH=3
rob: prep -top btn_rob_formal
disp: read_slang -D SYNTHESIS -D FORMAL_COVER btn_pkg.sv btn_disp.sv btn_disp_formal.sv --top btn_disp_formal -GBUILD=1
disp: prep -top btn_disp_formal
ctab: read_slang -D SYNTHESIS -D FORMAL_COVER btn_pkg.sv btn_macro_1p_model.sv fakeram7_64x256.sv btn_ram_1r1w.sv btn_ram_1p.sv btn_ctab_bank.sv btn_ctab_commit.sv btn_ctab_mask.sv btn_ctab.sv btn_ctab_formal.sv --top btn_ctab_formal
ctab: prep -top btn_ctab_formal
ctab: cutpoint btn_ctab_formal/u_ctab.g_bank*.u_mask.mask_r
core: read_slang -D SYNTHESIS -D FORMAL_COVER btn_pkg.sv btn_core_pkg.sv btn_ram_1p.sv btn_cnu_check.sv btn_cnu.sv btn_core_map.sv btn_core_code.sv btn_core_decision.sv btn_core_col.sv btn_core_channel.sv btn_core_read.sv btn_core_lane.sv btn_core_stage.sv btn_core_turn.sv btn_core_unload.sv btn_core.sv btn_core_formal.sv --top btn_core_formal
core: prep -top btn_core_formal
core: cutpoint btn_core_formal/u_core.p4_flip btn_core_formal/u_core.p4_fail_r
core: prep -top btn_core_formal
stat: read_slang -D SYNTHESIS -D FORMAL_COVER btn_ram_1r1w.sv btn_stat_rmw.sv btn_stat_formal.sv --top btn_stat_formal
stat: prep -top btn_stat_formal
lbuf: read_slang -D SYNTHESIS -D FORMAL_COVER btn_pkg.sv btn_ram_1r1w.sv btn_lbuf_fifo.sv btn_lbuf.sv btn_lbuf_record.sv btn_lbuf_formal.sv --top btn_lbuf_formal -GBUILD=1
lbuf: prep -top btn_lbuf_formal
gov: read_slang -D SYNTHESIS -D FORMAL_COVER btn_pkg.sv btn_gov.sv btn_gov_formal.sv --top btn_gov_formal
gov: prep -top btn_gov_formal
ingtrx: read_slang -D SYNTHESIS -D FORMAL_COVER btn_pkg.sv btn_mcs_lookup.sv btn_ing_shift.sv btn_ing_align.sv btn_ing.sv btn_lbuf_record.sv btn_ing_record.sv btn_ing_formal.sv --top btn_ing_formal -GBUILD=0 -GPORT_STREAM=0
ingrx2: read_slang -D SYNTHESIS -D FORMAL_COVER btn_pkg.sv btn_mcs_lookup.sv btn_ing_shift.sv btn_ing_align.sv btn_ing.sv btn_lbuf_record.sv btn_ing_record.sv btn_ing_formal.sv --top btn_ing_formal -GBUILD=1 -GPORT_STREAM=1
ingtrx: prep -top btn_ing_formal
ingfh: read_slang -D SYNTHESIS -D FORMAL_COVER btn_pkg.sv btn_mcs_lookup.sv btn_ing_shift.sv btn_ing_align.sv btn_ing.sv btn_lbuf_record.sv btn_ing_record.sv btn_ing_formal.sv --top btn_ing_formal -GBUILD=0 -GPORT_STREAM=0 -GHARQ=1
ingfh: prep -top btn_ing_formal
ingrx2: prep -top btn_ing_formal
enc: read_slang -D SYNTHESIS -D FORMAL_COVER btn_pkg.sv btn_enc_pkg.sv btn_ram_1r1w.sv btn_mcs_lookup.sv btn_enc_in.sv btn_enc_acc.sv btn_enc_par.sv btn_enc_out.sv btn_enc.sv btn_enc_record.sv btn_enc_formal.sv --top btn_enc_formal
enc: prep -top btn_enc_formal
enc: memory_map
enc: opt -fast
enc: opt_clean

[files]
../../rtl/btn_pkg.sv
../../rtl/btn_core_pkg.sv
../../rtl/btn_enc_pkg.sv
../../rtl/macros/btn_macro_1p_model.sv
../../rtl/macros/fakeram7_64x256.sv
../../rtl/btn_ram_1r1w.sv
../../rtl/btn_ram_1p.sv
../../rtl/btn_rob_free.sv
../../rtl/btn_rob_out.sv
../../rtl/btn_rob_unload.sv
../../rtl/btn_rob.sv
../../rtl/btn_disp.sv
../../rtl/btn_ctab_bank.sv
../../rtl/btn_ctab_commit.sv
../../rtl/btn_ctab_mask.sv
../../rtl/btn_ctab.sv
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
../../rtl/btn_stat_rmw.sv
../../rtl/btn_lbuf_fifo.sv
../../rtl/btn_lbuf.sv
../../rtl/btn_gov.sv
../../rtl/btn_mcs_lookup.sv
../../rtl/btn_ing_shift.sv
../../rtl/btn_ing_align.sv
../../rtl/btn_ing.sv
../../rtl/btn_enc_in.sv
../../rtl/btn_enc_acc.sv
../../rtl/btn_enc_par.sv
../../rtl/btn_enc_out.sv
../../rtl/btn_enc.sv
btn_rob_formal.sv
btn_disp_formal.sv
btn_ctab_formal.sv
btn_core_formal.sv
btn_stat_formal.sv
btn_lbuf_record.sv
btn_lbuf_formal.sv
btn_gov_formal.sv
btn_ing_record.sv
btn_ing_formal.sv
btn_enc_record.sv
btn_enc_formal.sv
