[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS btn_pkg.sv btn_gov.sv btn_gov_formal.sv --top btn_gov_formal
prep -top btn_gov_formal

[files]
../../rtl/btn_pkg.sv
../../rtl/btn_gov.sv
btn_gov_formal.sv
