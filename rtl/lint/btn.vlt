`verilator_config

// Register addresses, limits and field constants are shared by every unit, and
// each build reads only some of them.
lint_off -rule UNUSEDPARAM -file "*/btn_pkg.sv"

// The encoder is not built yet, so the top does not read its inputs, the
// encoder read port of the code table or the transmit stream's map and abort.
lint_off -rule UNUSEDSIGNAL -file "*/btn_top.sv" -match "*'i_enc_t*"
lint_off -rule UNUSEDSIGNAL -file "*/btn_top.sv" -match "*'i_cw_tready'*"
lint_off -rule UNUSEDSIGNAL -file "*/btn_top.sv" -match "*'map_active'*"
lint_off -rule PINCONNECTEMPTY -file "*/btn_top.sv" -match "*'o_enc_rd_*"

// RX2 has no encoder ports, so the shell leaves those outputs of the top open.
lint_off -rule PINCONNECTEMPTY -file "*/btn_rx2.sv" -match "*'o_enc_tready'*"
lint_off -rule PINCONNECTEMPTY -file "*/btn_rx2.sv" -match "*'o_cw_t*"

// The statistics count no length errors, so the len_err bit of the egress
// status is not read.
lint_off -rule UNUSEDSIGNAL -file "*/btn_stat.sv" -match "*'i_out_status'[23]*"

// The governor, the dispatch policy and the ingress abort look-ahead are
// built separately, so their settings from the register block are not read
// in the top yet.
lint_off -rule UNUSEDSIGNAL -file "*/btn_top.sv" -match "*'gov_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*/btn_top.sv" -match "*'disp_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*/btn_top.sv" -match "*'abort_next'*"
