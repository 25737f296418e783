[tasks]
trxs0 proof
trxs1 proof
rx2s0 proof
rx2s1 proof
fhs0 proof
fhs1 proof
cover reach
coverfh reach

[options]
proof: mode prove
proof: depth 1
reach: mode cover
reach: depth 12

[engines]
proof: smtbmc bitwuzla
reach: smtbmc yices

[script]
trxs0: read_slang -D SYNTHESIS btn_pkg.sv btn_macro_1r1w_model.sv fakeregfile_64x64.sv fakeregfile_128x64.sv btn_ram_1r1w.sv btn_stat_rmw.sv btn_stat.sv btn_stat_tap_pkg.sv btn_stat_tap.sv btn_stat_capture_formal.sv --top btn_stat_capture_formal -GBUILD=0 -GSTREAM=0
trxs1: read_slang -D SYNTHESIS btn_pkg.sv btn_macro_1r1w_model.sv fakeregfile_64x64.sv fakeregfile_128x64.sv btn_ram_1r1w.sv btn_stat_rmw.sv btn_stat.sv btn_stat_tap_pkg.sv btn_stat_tap.sv btn_stat_capture_formal.sv --top btn_stat_capture_formal -GBUILD=0 -GSTREAM=1
rx2s0: read_slang -D SYNTHESIS btn_pkg.sv btn_macro_1r1w_model.sv fakeregfile_64x64.sv fakeregfile_128x64.sv btn_ram_1r1w.sv btn_stat_rmw.sv btn_stat.sv btn_stat_tap_pkg.sv btn_stat_tap.sv btn_stat_capture_formal.sv --top btn_stat_capture_formal -GBUILD=1 -GSTREAM=0
rx2s1: read_slang -D SYNTHESIS btn_pkg.sv btn_macro_1r1w_model.sv fakeregfile_64x64.sv fakeregfile_128x64.sv btn_ram_1r1w.sv btn_stat_rmw.sv btn_stat.sv btn_stat_tap_pkg.sv btn_stat_tap.sv btn_stat_capture_formal.sv --top btn_stat_capture_formal -GBUILD=1 -GSTREAM=1
fhs0: read_slang -D SYNTHESIS btn_pkg.sv btn_macro_1r1w_model.sv fakeregfile_64x64.sv fakeregfile_128x64.sv btn_ram_1r1w.sv btn_stat_rmw.sv btn_stat.sv btn_stat_tap_pkg.sv btn_stat_tap.sv btn_stat_capture_formal.sv --top btn_stat_capture_formal -GBUILD=0 -GHARQ=1 -GSTREAM=0
fhs1: read_slang -D SYNTHESIS btn_pkg.sv btn_macro_1r1w_model.sv fakeregfile_64x64.sv fakeregfile_128x64.sv btn_ram_1r1w.sv btn_stat_rmw.sv btn_stat.sv btn_stat_tap_pkg.sv btn_stat_tap.sv btn_stat_capture_formal.sv --top btn_stat_capture_formal -GBUILD=0 -GHARQ=1 -GSTREAM=1
cover: read_slang -D SYNTHESIS -D FORMAL_COVER btn_pkg.sv btn_macro_1r1w_model.sv fakeregfile_64x64.sv fakeregfile_128x64.sv btn_ram_1r1w.sv btn_stat_rmw.sv btn_stat.sv btn_stat_tap_pkg.sv btn_stat_tap.sv btn_stat_capture_formal.sv --top btn_stat_capture_formal -GBUILD=1 -GSTREAM=1
coverfh: read_slang -D SYNTHESIS -D FORMAL_COVER btn_pkg.sv btn_macro_1r1w_model.sv fakeregfile_64x64.sv fakeregfile_128x64.sv btn_ram_1r1w.sv btn_stat_rmw.sv btn_stat.sv btn_stat_tap_pkg.sv btn_stat_tap.sv btn_stat_capture_formal.sv --top btn_stat_capture_formal -GBUILD=0 -GHARQ=1 -GSTREAM=0
prep -top btn_stat_capture_formal

[files]
../../rtl/btn_pkg.sv
../../rtl/macros/btn_macro_1r1w_model.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/btn_ram_1r1w.sv
../../rtl/btn_stat_rmw.sv
../../rtl/btn_stat.sv
btn_stat_tap_pkg.sv
btn_stat_tap.sv
btn_stat_capture_formal.sv
