// Counter read-modify-write unit with a free event source, for the lost-update proof.
module btn_stat_formal #(
    parameter  int COUNTERS = 2,
    parameter  int INC_W    = 3,
    parameter  int DEPTH    = 4,
    localparam int COUNT_W  = 32,
    localparam int ADDR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // FREE EVENT SOURCE AND REGISTER READS
    input logic                           i_snapshot,
    input logic                           i_valid,
    input logic                           i_bank,
    input logic [  ADDR_W-1:0]            i_addr,
    input logic [COUNTERS-1:0][INC_W-1:0] i_inc,
    input logic                           i_rd_en,
    input logic [  ADDR_W-1:0]            i_rd_addr,

    // WATCHED ENTRY
    input logic [ADDR_W-1:0] i_watch_addr
);

  localparam int BANKS = 2;

  typedef logic [COUNTERS-1:0][COUNT_W-1:0] word_t;

  function automatic word_t widen(input logic [COUNTERS-1:0][INC_W-1:0] inc);
    word_t word;
    for (int k = 0; k < COUNTERS; k++) begin
      word[k] = COUNT_W'(inc[k]);
    end
    return word;
  endfunction

  function automatic word_t add(input word_t left, input word_t right);
    word_t sum;
    for (int k = 0; k < COUNTERS; k++) begin
      sum[k] = left[k] + right[k];
    end
    return sum;
  endfunction

  // RESET IN THE FIRST CYCLE ONLY
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    assume (i_rst_n == started_r);
  end

  // LIVE BANK
  logic live_r;
  logic snapshot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r     <= 1'b0;
      snapshot_r <= 1'b0;
    end else begin
      live_r     <= live_r ^ i_snapshot;
      snapshot_r <= i_snapshot;
    end
  end

  // WATCHED ENTRY
  logic [ADDR_W-1:0] watch_r;

  always_ff @(posedge i_clk) begin
    watch_r <= i_watch_addr;
  end

  always_comb begin
    assume (32'(i_watch_addr) < DEPTH);
    if (started_r) begin
      assume (i_watch_addr == watch_r);
    end
  end

  // DEVICE UNDER PROOF
  logic  rd_busy;
  word_t rd_data;

  btn_stat_rmw #(
      .COUNTERS(COUNTERS),
      .INC_W(INC_W),
      .DEPTH(DEPTH)
  ) u_rmw (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_live(live_r),
      .i_snapshot(i_snapshot),
      .i_valid(i_valid),
      .i_bank(i_bank),
      .i_addr(i_addr),
      .i_inc(i_inc),
      .o_rd_busy(rd_busy),
      .i_rd_en(i_rd_en),
      .i_rd_addr(i_rd_addr),
      .o_rd_data(rd_data)
  );

  // SOURCE RULES
  // Updates may come every cycle, to either bank and to any entry. A read
  // waits for the frozen bank to drain and never meets a snapshot or an
  // update of the frozen bank.
  always_comb begin
    if (i_rst_n) begin
      assume (32'(i_addr) < DEPTH);
      assume (32'(i_rd_addr) < DEPTH);
      assume (!(i_snapshot && snapshot_r));
      if (i_rd_en) begin
        assume (!rd_busy);
        assume (!i_snapshot);
        assume (!i_valid || (i_bank == live_r));
      end
    end
  end

  // SHADOW COUNT
  // Every update offered to the watched entry counts, except one that a
  // snapshot drops on its way to the bank being cleared.
  word_t [BANKS-1:0] shadow_r;
  logic              offer_kept;

  assign offer_kept = i_valid && (i_addr == watch_r) && !(i_snapshot && (i_bank != live_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= '0;
    end else begin
      if (offer_kept) begin
        shadow_r[i_bank] <= add(shadow_r[i_bank], widen(i_inc));
      end
      if (i_snapshot) begin
        shadow_r[!live_r] <= '0;
      end
    end
  end

  // PIPELINE AND RAM CONTENTS OF THE WATCHED ENTRY
  logic  [BANKS-1:0] pend_b;
  logic  [BANKS-1:0] pend_c;
  logic  [BANKS-1:0] pend_d;
  word_t [BANKS-1:0] stored;
  word_t [BANKS-1:0] value;
  word_t [BANKS-1:0] settled;
  word_t [BANKS-1:0] expected;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign stored[bank] = u_rmw.g_bank[bank].u_ram.g_flops.mem_r[watch_r];
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      pend_b[b] = u_rmw.b_valid_r && (u_rmw.b_bank_r == 1'(b)) && (u_rmw.b_addr_r == watch_r);
      pend_c[b] = u_rmw.c_valid_r && (u_rmw.c_bank_r == 1'(b)) && (u_rmw.c_addr_r == watch_r);
      pend_d[b] = u_rmw.d_valid_r && (u_rmw.d_bank_r == 1'(b)) && (u_rmw.d_addr_r == watch_r);
      value[b] = u_rmw.stale_r[b][watch_r] ? '0 : stored[b];
      settled[b] = pend_c[b] ? u_rmw.c_word_r : value[b];
      expected[b] = add(settled[b], pend_b[b] ? widen(u_rmw.b_inc_r) : '0);
    end
  end

  // READ OF THE WATCHED ENTRY
  logic  read_r;
  word_t read_expected_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= 1'b0;
    end else begin
      read_r <= i_rd_en && (i_rd_addr == watch_r);
    end
    read_expected_r <= shadow_r[!live_r];
  end

  // PROPERTIES
  always_comb begin
    if (i_rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        // nothing lost and nothing counted twice
        if (!pend_b[b] && !pend_c[b]) begin
          assert (value[b] == shadow_r[b]);
        end
        if (pend_b[b]) begin
          assert (add(u_rmw.b_old, widen(u_rmw.b_inc_r)) == shadow_r[b]);
        end

        // helper invariants of the forwarding path
        assert (expected[b] == shadow_r[b]);
        if (pend_b[b]) begin
          assert (u_rmw.b_old == settled[b]);
        end
        if (pend_d[b]) begin
          assert (!u_rmw.stale_r[b][watch_r]);
          assert (stored[b] == u_rmw.d_word_r);
        end
      end

      // the read port returns the shadow count
      if (read_r) begin
        assert (rd_data == read_expected_r);
      end
    end
  end

  // REACHABILITY
`ifdef FORMAL_COVER
  always_comb begin
    if (i_rst_n) begin
      cover (pend_b[0] && pend_c[0] && pend_d[0]);
      cover (read_r && (rd_data[0] != '0));
      cover (snapshot_r && pend_b[!live_r]);
    end
  end
`endif

endmodule
