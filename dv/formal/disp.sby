[tasks]
trx
rx2

[options]
mode prove

[engines]
abc pdr

[script]
trx: read_slang -D SYNTHESIS btn_pkg.sv btn_disp.sv btn_disp_formal.sv --top btn_disp_formal -GBUILD=0
rx2: read_slang -D SYNTHESIS btn_pkg.sv btn_disp.sv btn_disp_formal.sv --top btn_disp_formal -GBUILD=1
prep -top btn_disp_formal

[files]
../../rtl/btn_pkg.sv
../../rtl/btn_disp.sv
btn_disp_formal.sv
