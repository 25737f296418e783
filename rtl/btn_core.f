btn_pkg.sv
btn_core_pkg.sv
btn_ram_1p.sv
btn_cnu.sv
btn_core_map.sv
btn_core_app.sv
btn_core_unload.sv
btn_core.sv
