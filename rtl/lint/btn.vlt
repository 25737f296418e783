`verilator_config

// Register addresses, limits and field constants are shared by every unit, and
// each build reads only some of them.
lint_off -rule UNUSEDPARAM -file "*/btn_pkg.sv"

// The encoder is not built yet, so the top does not read its inputs, the
// encoder read port of the code table or the transmit stream's map and abort.
lint_off -rule UNUSEDSIGNAL -file "*/btn_top.sv" -match "*'i_enc_t*"
lint_off -rule UNUSEDSIGNAL -file "*/btn_top.sv" -match "*'i_cw_tready'*"
lint_off -rule UNUSEDSIGNAL -file "*/btn_top.sv" -match "*'map_active'*"
lint_off -rule UNUSEDSIGNAL -file "*/btn_top.sv" -match "*'abort'*"
lint_off -rule PINCONNECTEMPTY -file "*/btn_top.sv" -match "*'o_enc_rd_*"

// RX2 has no encoder ports, so the shell leaves those outputs of the top open.
lint_off -rule PINCONNECTEMPTY -file "*/btn_rx2.sv" -match "*'o_enc_tready'*"
lint_off -rule PINCONNECTEMPTY -file "*/btn_rx2.sv" -match "*'o_cw_t*"

// The dispatcher's ROB reserves will read the entries held per stream. Until
// they are wired, the top leaves the ROB's per-stream count unread.
lint_off -rule UNUSEDSIGNAL -file "*/btn_top.sv" -match "*'rob_held'*"

// The buffer's slot reserves will read which ports offer a first beat. Until
// they are wired, the top leaves the ingress flag unread.
lint_off -rule UNUSEDSIGNAL -file "*/btn_top.sv" -match "*'first_wait'*"
