// Code table with a free register master, free shadow maps and free frame traffic, for the bank and commit proofs.
module btn_ctab_formal
  import btn_pkg::*;
#(
    parameter int Z = 4,
    parameter int NUM_CODES = 2,
    parameter int MAX_FRAMES = 100  // frames in flight per bank, above lbuf plus ROB
) (
    input logic i_clk,
    input logic i_rst_n,

    // FREE REGISTER MASTER
    input logic                  i_reg_req,
    input logic                  i_reg_write,
    input logic [APB_ADDR_W-1:0] i_reg_addr,
    input logic [          31:0] i_reg_wdata,

    // FREE SHADOW MAPS, VALID AND BANK ONLY
    input logic [NUM_STREAMS-1:0][MCS_ENTRIES-1:0] i_shadow_valid,
    input logic [NUM_STREAMS-1:0][MCS_ENTRIES-1:0] i_shadow_bank,

    // FREE INGRESS AND ROB EVENTS
    input logic [NUM_STREAMS-1:0]              i_in_frame,
    input logic [NUM_STREAMS-1:0]              i_frame_end,
    input logic [NUM_STREAMS-1:0]              i_ref_inc,
    input logic [NUM_STREAMS-1:0][ENTRY_W-1:0] i_ref_inc_entry,
    input logic                                i_ref_dec,
    input logic                                i_ref_dec_bank,

    // FREE ENCODER RELEASE
    input logic i_enc_ref_dec,
    input logic i_enc_ref_dec_bank
);

  localparam int COUNT_W = 8;

  // RESET IN THE FIRST CYCLE ONLY
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    assume (i_rst_n == started_r);
  end

  // DEVICE UNDER PROOF
  logic                                       reg_ack;
  logic                                       reg_err;
  logic                                       bank_open;
  logic                                       bank_open_bank;
  mcs_map_t  [NUM_STREAMS-1:0]                map_shadow;
  mcs_map_t  [NUM_STREAMS-1:0]                map_active;
  logic      [NUM_STREAMS-1:0]                commit_pending;
  logic      [NUM_STREAMS-1:0]                commit_landed;
  logic      [NUM_STREAMS-1:0]                ref_inc_bank;
  code_cfg_t [  NUM_BANKS-1:0][MAX_CODES-1:0] code_cfg;

  btn_ctab #(
      .Z(Z),
      .NUM_CODES(NUM_CODES)
  ) u_ctab (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_reg_req(i_reg_req),
      .i_reg_write(i_reg_write),
      .i_reg_addr(i_reg_addr),
      .i_reg_wdata(i_reg_wdata),
      .o_reg_ack(reg_ack),
      .o_reg_rdata(),
      .o_reg_err(reg_err),
      .i_map_shadow(map_shadow),
      .o_map_active(map_active),
      .o_commit_pending(commit_pending),
      .o_commit_landed(commit_landed),
      .i_in_frame(i_in_frame),
      .i_frame_end(i_frame_end),
      .o_bank_open(bank_open),
      .o_bank_open_bank(bank_open_bank),
      .i_ref_inc(i_ref_inc),
      .i_ref_inc_bank(ref_inc_bank),
      .i_ref_dec(i_ref_dec),
      .i_ref_dec_bank(i_ref_dec_bank),
      .i_enc_ref_dec(i_enc_ref_dec),
      .i_enc_ref_dec_bank(i_enc_ref_dec_bank),
      .o_code_cfg(code_cfg),
      .i_row_rd_en(1'b0),
      .i_row_rd_bank(1'b0),
      .i_row_rd_code('0),
      .i_row_rd_group('0),
      .o_row_rd_rows(),
      .i_enc_rd_en(1'b0),
      .i_enc_rd_bank(1'b0),
      .i_enc_rd_code('0),
      .i_enc_rd_group('0),
      .o_enc_rd_mask(),
      .o_enc_rd_shift(),
      .o_enc_rd_diag(),
      .o_enc_rd_sub()
  );

  // REGISTER MASTER
  // APB holds a code-table request and its transfer until the acknowledge and
  // runs one access at a time, so no shadow write falls inside a code-table
  // access.
  logic                  req_hold_r;
  logic                  reg_write_r;
  logic [APB_ADDR_W-1:0] reg_addr_r;
  logic [          31:0] reg_wdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_hold_r <= 1'b0;
    end else begin
      req_hold_r <= i_reg_req && !reg_ack;
    end
    reg_write_r <= i_reg_write;
    reg_addr_r  <= i_reg_addr;
    reg_wdata_r <= i_reg_wdata;
  end

  always_comb begin
    if (i_rst_n && req_hold_r) begin
      assume (i_reg_req);
      assume ({i_reg_write, i_reg_addr, i_reg_wdata} == {reg_write_r, reg_addr_r, reg_wdata_r});
    end
  end

  // SHADOW MAPS
  // A shadow map changes only between code-table accesses and never while
  // its commit is pending, as the register block rejects such writes.
  logic [NUM_STREAMS-1:0][MCS_ENTRIES-1:0] shadow_valid_r;
  logic [NUM_STREAMS-1:0][MCS_ENTRIES-1:0] shadow_bank_r;

  always_ff @(posedge i_clk) begin
    shadow_valid_r <= i_shadow_valid;
    shadow_bank_r  <= i_shadow_bank;
  end

  always_comb begin
    map_shadow = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int e = 0; e < MCS_ENTRIES; e++) begin
        map_shadow[s][e].valid = i_shadow_valid[s][e];
        map_shadow[s][e].bank  = i_shadow_bank[s][e];
      end
      if (i_rst_n && started_r && (i_reg_req || req_hold_r || commit_pending[s])) begin
        assume (i_shadow_valid[s] == shadow_valid_r[s]);
        assume (i_shadow_bank[s] == shadow_bank_r[s]);
      end
    end
  end

  // BANK REFERENCES
  // A header takes the bank of a valid entry of its stream's active map, as
  // btn_ing_formal and btn_enc_formal prove. The ROB and the encoder release
  // only references that frames still hold, and both may release the same
  // bank in one cycle.
  logic [NUM_BANKS-1:0][COUNT_W-1:0] held_r;
  logic [NUM_BANKS-1:0][        1:0] released;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      ref_inc_bank[s] = map_active[s][i_ref_inc_entry[s]].bank;
      if (i_ref_inc[s]) begin
        assume (map_active[s][i_ref_inc_entry[s]].valid);
        assume (32'(held_r[ref_inc_bank[s]]) < MAX_FRAMES);
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      released[b] = 2'(i_ref_dec && (i_ref_dec_bank == 1'(b)))
                  + 2'(i_enc_ref_dec && (i_enc_ref_dec_bank == 1'(b)));
      assume (COUNT_W'(released[b]) <= held_r[b]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        held_r[b] <= held_r[b]
                   + COUNT_W'(i_ref_inc[0] && (ref_inc_bank[0] == 1'(b)))
                   + COUNT_W'(i_ref_inc[1] && (ref_inc_bank[1] == 1'(b)))
                   - COUNT_W'(released[b]);
      end
    end
  end

  // BANK STATE AS SPECIFIED
  logic [NUM_BANKS-1:0] active;
  logic [NUM_BANKS-1:0] busy;

  always_comb begin
    active = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int e = 0; e < MCS_ENTRIES; e++) begin
        if (map_active[s][e].valid) begin
          active[map_active[s][e].bank] = 1'b1;
        end
        if (commit_pending[s] && map_shadow[s][e].valid) begin
          active[map_shadow[s][e].bank] = 1'b1;
        end
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      busy[b] = active[b] || (held_r[b] != '0);
    end
  end

  // WRITES TO EACH BANK
  logic      [NUM_BANKS-1:0]                busy_r;
  code_cfg_t [NUM_BANKS-1:0][NUM_CODES-1:0] cfg_r;
  logic      [NUM_BANKS-1:0]                shift_write;

  assign shift_write[0] = u_ctab.g_bank[0].u_bank.i_reg_wr_en;
  assign shift_write[1] = u_ctab.g_bank[1].u_bank.i_reg_wr_en;

  // Block masks are written only by an applied CODE, layer-order or CT_DATA
  // request, and only in the open bank. The request kinds are the code
  // table's own encoding.
  localparam logic [3:0] KIND_WSEL = 4'd1;
  localparam logic [3:0] KIND_CODE_CFG = 4'd4;
  localparam logic [3:0] KIND_ORDER_HI = 4'd6;
  localparam logic [3:0] KIND_CT_DATA = 4'd8;
  logic table_write;

  assign table_write = u_ctab.apply && (((u_ctab.kind_r >= KIND_CODE_CFG)
                       && (u_ctab.kind_r <= KIND_ORDER_HI)) || (u_ctab.kind_r == KIND_CT_DATA));

  always_ff @(posedge i_clk) begin
    busy_r <= i_rst_n ? busy : '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int n = 0; n < NUM_CODES; n++) begin
        cfg_r[b][n] <= code_cfg[b][n];
      end
    end
  end

  // COMMIT LANDING
  logic     [NUM_STREAMS-1:0] boundary;
  logic     [NUM_STREAMS-1:0] boundary_r;
  logic     [NUM_STREAMS-1:0] pending_r;
  logic                       reg_ack_r;
  logic     [NUM_STREAMS-1:0] request_r;
  mcs_map_t [NUM_STREAMS-1:0] shadow_r;

  assign boundary = ~i_in_frame | i_frame_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      boundary_r <= '0;
      pending_r  <= '0;
      reg_ack_r  <= 1'b0;
    end else begin
      boundary_r <= boundary;
      pending_r  <= commit_pending;
      reg_ack_r  <= reg_ack;
    end
    shadow_r <= map_shadow;
  end

  // BANK OPENED BY CT_WSEL
  // A CT_WSEL write of 0 or 1 that the code table accepts opens that bank at
  // the end of its acknowledge cycle.
  logic wsel_open;
  logic opened_r;
  logic opened_bank_r;

  assign wsel_open = reg_ack && !reg_err && i_reg_write && (i_reg_addr == REG_CT_WSEL)
      && (i_reg_wdata[31:1] == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      opened_r <= 1'b0;
    end else begin
      opened_r <= wsel_open;
    end
    opened_bank_r <= i_reg_wdata[0];
  end

  // PROPERTIES
  logic checking;

  assign checking = i_rst_n && started_r;

  always_comb begin
    if (checking) begin
      // no write to a bank that is active or referenced
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (shift_write[b]) begin
          assert (!busy[b]);
        end
        if (busy_r[b]) begin
          for (int n = 0; n < NUM_CODES; n++) begin
            assert (code_cfg[b][n] == cfg_r[b][n]);
          end
        end
      end

      if (table_write) begin
        assert (u_ctab.any_open && !busy[u_ctab.open_bank]);
      end

      // induction invariants
      for (int b = 0; b < NUM_BANKS; b++) begin
        assert (u_ctab.u_commit.count_r[b] == held_r[b]);
        if (u_ctab.open_r[b]) begin
          assert (!busy[b]);
        end
        if (u_ctab.state_r != 2'd0) begin
          assert (u_ctab.bank_busy_r[b] == busy[b]);
        end
      end
      assert (u_ctab.open_r != 2'b11);

      // an acknowledge answers a request
      if (reg_ack) begin
        assert (i_reg_req);
      end

      // a bank opens with each accepted CT_WSEL write of 0 or 1, and at no other time
      assert (bank_open == wsel_open);
      if (bank_open) begin
        assert (bank_open_bank == i_reg_wdata[0]);
        assert (!busy[bank_open_bank]);
      end
      if (opened_r) begin
        assert (u_ctab.open_r == (NUM_BANKS'(1) << opened_bank_r));
      end

      // helper invariants of the request in the code table
      if (u_ctab.state_r != 2'd0) begin
        assert (req_hold_r);
        assert (u_ctab.write_r == reg_write_r);
        assert ((u_ctab.kind_r == KIND_WSEL) == (reg_addr_r == REG_CT_WSEL));
      end

      // a pending commit lands in the cycle of its stream's frame boundary
      // and becomes pending only in the cycle after an acknowledge
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (commit_pending[s] && !pending_r[s]) begin
          assert (reg_ack_r);
        end
        assert (commit_landed[s] == (commit_pending[s] && boundary[s]));
        if (pending_r[s] && boundary_r[s]) begin
          assert (map_active[s] == shadow_r[s]);
        end
      end
    end
  end

  // REACHABILITY
`ifdef FORMAL_COVER
  always_comb begin
    if (i_rst_n) begin
      cover (i_enc_ref_dec && (held_r[i_enc_ref_dec_bank] == COUNT_W'(1)));
      cover (shift_write[0]);
      cover (bank_open && bank_open_bank);
      cover (reg_ack && reg_err && i_reg_write && (i_reg_addr == REG_CT_WSEL)
             && (i_reg_wdata == 32'd1));
    end
  end
`endif

endmodule
