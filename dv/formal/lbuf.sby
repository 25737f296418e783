[tasks]
trx
rx2

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
trx: read_slang -D SYNTHESIS btn_pkg.sv btn_ram_1r1w.sv btn_lbuf_fifo.sv btn_lbuf.sv btn_lbuf_record.sv btn_lbuf_formal.sv --top btn_lbuf_formal -GBUILD=0
rx2: read_slang -D SYNTHESIS btn_pkg.sv btn_ram_1r1w.sv btn_lbuf_fifo.sv btn_lbuf.sv btn_lbuf_record.sv btn_lbuf_formal.sv --top btn_lbuf_formal -GBUILD=1
prep -top btn_lbuf_formal

[files]
../../rtl/btn_pkg.sv
../../rtl/btn_ram_1r1w.sv
../../rtl/btn_lbuf_fifo.sv
../../rtl/btn_lbuf.sv
btn_lbuf_record.sv
btn_lbuf_formal.sv
