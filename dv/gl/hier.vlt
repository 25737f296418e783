`verilator_config

// CORE
hier_block -module "btn_core"
hier_block -module "btn_core_col_at_*"
hier_block -module "btn_core_lane_at_*"
hier_block -module "btn_core_stage_at_*"
hier_block -module "btn_cnu_check_at_*"
hier_block -module "btn_ram_1p_at_btn_core_*"

// REST OF THE TOP
hier_block -module "btn_ctab_at_*"
hier_block -module "btn_stat_at_*"
hier_block -module "btn_rob_at_*"
