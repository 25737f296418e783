[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS btn_ram_1r1w.sv btn_stat_rmw.sv btn_stat_formal.sv --top btn_stat_formal
prep -top btn_stat_formal

[files]
../../rtl/btn_ram_1r1w.sv
../../rtl/btn_stat_rmw.sv
btn_stat_formal.sv
