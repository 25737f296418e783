[tasks]
trx
fh
rx2s0
rx2s1

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
trx: read_slang -D SYNTHESIS btn_pkg.sv btn_mcs_lookup.sv btn_ing_shift.sv btn_ing_align.sv btn_ing.sv btn_lbuf_record.sv btn_ing_record.sv btn_ing_formal.sv --top btn_ing_formal -GBUILD=0 -GPORT_STREAM=0
fh: read_slang -D SYNTHESIS btn_pkg.sv btn_mcs_lookup.sv btn_ing_shift.sv btn_ing_align.sv btn_ing.sv btn_lbuf_record.sv btn_ing_record.sv btn_ing_formal.sv --top btn_ing_formal -GBUILD=0 -GPORT_STREAM=0 -GHARQ=1
rx2s0: read_slang -D SYNTHESIS btn_pkg.sv btn_mcs_lookup.sv btn_ing_shift.sv btn_ing_align.sv btn_ing.sv btn_lbuf_record.sv btn_ing_record.sv btn_ing_formal.sv --top btn_ing_formal -GBUILD=1 -GPORT_STREAM=0
rx2s1: read_slang -D SYNTHESIS btn_pkg.sv btn_mcs_lookup.sv btn_ing_shift.sv btn_ing_align.sv btn_ing.sv btn_lbuf_record.sv btn_ing_record.sv btn_ing_formal.sv --top btn_ing_formal -GBUILD=1 -GPORT_STREAM=1
prep -top btn_ing_formal

[files]
../../rtl/btn_pkg.sv
../../rtl/btn_mcs_lookup.sv
../../rtl/btn_ing_shift.sv
../../rtl/btn_ing_align.sv
../../rtl/btn_ing.sv
btn_lbuf_record.sv
btn_ing_record.sv
btn_ing_formal.sv
