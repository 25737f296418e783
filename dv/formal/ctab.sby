[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS btn_pkg.sv btn_macro_1p_model.sv fakeram7_64x256.sv btn_ram_1r1w.sv btn_ram_1p.sv btn_ctab_bank.sv btn_ctab_commit.sv btn_ctab_mask.sv btn_ctab.sv btn_ctab_formal.sv --top btn_ctab_formal
prep -top btn_ctab_formal
cutpoint btn_ctab_formal/u_ctab.g_bank*.u_mask.mask_r

[files]
../../rtl/btn_pkg.sv
../../rtl/macros/btn_macro_1p_model.sv
../../rtl/macros/fakeram7_64x256.sv
../../rtl/btn_ram_1r1w.sv
../../rtl/btn_ram_1p.sv
../../rtl/btn_ctab_bank.sv
../../rtl/btn_ctab_commit.sv
../../rtl/btn_ctab_mask.sv
../../rtl/btn_ctab.sv
btn_ctab_formal.sv
