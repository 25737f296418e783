[tasks]
trx
rx2
fh

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
trx: read_slang -D SYNTHESIS btn_pkg.sv btn_ram_1r1w.sv btn_rob_free.sv btn_rob_out.sv btn_rob_unload.sv btn_rob.sv btn_rob_formal.sv --top btn_rob_formal -GBUILD=0 -GDEPTH=3
rx2: read_slang -D SYNTHESIS btn_pkg.sv btn_ram_1r1w.sv btn_rob_free.sv btn_rob_out.sv btn_rob_unload.sv btn_rob.sv btn_rob_formal.sv --top btn_rob_formal -GBUILD=1 -GDEPTH=3
fh: read_slang -D SYNTHESIS btn_pkg.sv btn_ram_1r1w.sv btn_rob_free.sv btn_rob_out.sv btn_rob_unload.sv btn_rob.sv btn_rob_formal.sv --top btn_rob_formal -GBUILD=0 -GDEPTH=3 -GHARQ=1
prep -top btn_rob_formal

[files]
../../rtl/btn_pkg.sv
../../rtl/btn_ram_1r1w.sv
../../rtl/btn_rob_free.sv
../../rtl/btn_rob_out.sv
../../rtl/btn_rob_unload.sv
../../rtl/btn_rob.sv
btn_rob_formal.sv
