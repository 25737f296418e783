[tasks]
trx
rx2

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
trx: read_slang -D SYNTHESIS btn_pkg.sv btn_macro_1r1w_model.sv fakeregfile_64x64.sv fakeregfile_128x64.sv btn_ram_1r1w.sv btn_stat_rmw.sv btn_stat.sv btn_stat_capture_formal.sv --top btn_stat_capture_formal -GBUILD=0
rx2: read_slang -D SYNTHESIS btn_pkg.sv btn_macro_1r1w_model.sv fakeregfile_64x64.sv fakeregfile_128x64.sv btn_ram_1r1w.sv btn_stat_rmw.sv btn_stat.sv btn_stat_capture_formal.sv --top btn_stat_capture_formal -GBUILD=1
prep -top btn_stat_capture_formal

[files]
../../rtl/btn_pkg.sv
../../rtl/macros/btn_macro_1r1w_model.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/btn_ram_1r1w.sv
../../rtl/btn_stat_rmw.sv
../../rtl/btn_stat.sv
btn_stat_capture_formal.sv
