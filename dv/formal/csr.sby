[tasks]
trx proof
rx2 proof
fh proof
cover reach
coverfh reach

[options]
proof: mode prove
proof: depth 2
reach: mode cover
reach: depth 12

[engines]
proof: smtbmc bitwuzla
reach: smtbmc yices

[script]
trx: read_slang -D SYNTHESIS btn_pkg.sv btn_macro_1r1w_model.sv fakeregfile_64x64.sv fakeregfile_128x64.sv btn_ram_1r1w.sv btn_stat_rmw.sv btn_stat.sv btn_csr.sv btn_csr_formal.sv --top btn_csr_formal -GBUILD=0
rx2: read_slang -D SYNTHESIS btn_pkg.sv btn_macro_1r1w_model.sv fakeregfile_64x64.sv fakeregfile_128x64.sv btn_ram_1r1w.sv btn_stat_rmw.sv btn_stat.sv btn_csr.sv btn_csr_formal.sv --top btn_csr_formal -GBUILD=1
fh: read_slang -D SYNTHESIS btn_pkg.sv btn_macro_1r1w_model.sv fakeregfile_64x64.sv fakeregfile_128x64.sv btn_ram_1r1w.sv btn_stat_rmw.sv btn_stat.sv btn_csr.sv btn_csr_formal.sv --top btn_csr_formal -GBUILD=0 -GHARQ=1
cover: read_slang -D SYNTHESIS -D FORMAL_COVER btn_pkg.sv btn_macro_1r1w_model.sv fakeregfile_64x64.sv fakeregfile_128x64.sv btn_ram_1r1w.sv btn_stat_rmw.sv btn_stat.sv btn_csr.sv btn_csr_formal.sv --top btn_csr_formal -GBUILD=1
coverfh: read_slang -D SYNTHESIS -D FORMAL_COVER btn_pkg.sv btn_macro_1r1w_model.sv fakeregfile_64x64.sv fakeregfile_128x64.sv btn_ram_1r1w.sv btn_stat_rmw.sv btn_stat.sv btn_csr.sv btn_csr_formal.sv --top btn_csr_formal -GBUILD=0 -GHARQ=1
prep -top btn_csr_formal

[files]
../../rtl/btn_pkg.sv
../../rtl/macros/btn_macro_1r1w_model.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/btn_ram_1r1w.sv
../../rtl/btn_stat_rmw.sv
../../rtl/btn_stat.sv
../../rtl/btn_csr.sv
btn_csr_formal.sv
