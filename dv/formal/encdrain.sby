[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL_DRAIN btn_pkg.sv btn_enc_pkg.sv btn_ram_1r1w.sv btn_mcs_lookup.sv btn_enc_in.sv btn_enc_acc.sv btn_enc_par.sv btn_enc_out.sv btn_enc.sv btn_enc_record.sv btn_enc_formal.sv --top btn_enc_formal
prep -top btn_enc_formal
memory_map
opt -fast
opt_clean

[files]
../../rtl/btn_pkg.sv
../../rtl/btn_enc_pkg.sv
../../rtl/btn_ram_1r1w.sv
../../rtl/btn_mcs_lookup.sv
../../rtl/btn_enc_in.sv
../../rtl/btn_enc_acc.sv
../../rtl/btn_enc_par.sv
../../rtl/btn_enc_out.sv
../../rtl/btn_enc.sv
btn_enc_record.sv
btn_enc_formal.sv
