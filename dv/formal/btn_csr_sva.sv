// Register block checks at its ports, bound in for simulation.
module btn_csr_sva
  import btn_pkg::*;
#(
    parameter int Z = 64,
    parameter int NUM_CODES = 8,
    parameter bit HARQ = 1'b0
) (
    input logic                                          i_clk,
    input logic                                          i_rst_n,
    input logic                                          i_psel,
    input logic                                          i_penable,
    input logic                                          i_pwrite,
    input logic     [    APB_ADDR_W-1:0]                 i_paddr,
    input logic     [              31:0]                 i_pwdata,
    input logic     [               3:0]                 i_pstrb,
    input logic                                          i_pready,
    input logic     [              31:0]                 i_prdata,
    input logic                                          i_pslverr,
    input logic     [   NUM_STREAMS-1:0]                 i_hdr_err,
    input logic     [   NUM_STREAMS-1:0]                 i_len_err,
    input logic                                          i_snapshot,
    input logic                                          i_st_req,
    input logic                                          i_st_stream,
    input logic     [       ENTRY_W-1:0]                 i_st_entry,
    input logic     [STAT_COUNTER_W-1:0]                 i_st_counter,
    input logic                                          i_st_ack,
    input logic     [        STAT_W-1:0]                 i_st_rdata,
    input logic     [   NUM_STREAMS-1:0][WIN_LOG2_W-1:0] i_win_log2n,
    input logic                                          i_win_restart,
    input logic                                          i_ct_req,
    input logic                                          i_ct_write,
    input logic     [    APB_ADDR_W-1:0]                 i_ct_addr,
    input logic     [              31:0]                 i_ct_wdata,
    input logic                                          i_ct_ack,
    input logic     [              31:0]                 i_ct_rdata,
    input logic                                          i_ct_err,
    input logic     [   NUM_STREAMS-1:0]                 i_commit_pending,
    input mcs_map_t [   NUM_STREAMS-1:0]                 i_map_shadow,
    input logic     [   NUM_STREAMS-1:0]                 i_abort,
    input logic     [   NUM_STREAMS-1:0]                 i_abort_next
);

  localparam int COUNTERS = 2 * NUM_STREAMS;  // HDR_DROP0, HDR_DROP1, LEN_ERR0, LEN_ERR1
  localparam int STAT_WAITS = 2;
  localparam int SNAP_WAITS = 4;
  localparam int SNAP_WINDOW = 4;
  localparam int GAP_W = 3;
  localparam int WAIT_W = 3;
  localparam int WORD_OFFSET_W = 2;
  localparam logic [15:0] STAT_WINDOW_MASK = 16'hF800;
  localparam logic [15:0] CODE_WINDOW_MASK = 16'hFE00;
  localparam logic [15:0] MCS_WINDOW_MASK = 16'hFF80;
  localparam int CT_DATA_BIT = 15;
  localparam int STAT_COUNTER_LSB = 2;
  localparam int STAT_STREAM_BIT = 10;
  localparam int COUNTER_LSB = 2;
  localparam int MAX_SHORTEN = max_shorten(Z);

  // TRANSFER KINDS
  logic access;
  logic done;
  logic stat_read;
  logic ct_access;
  logic local_access;
  logic snap_write;
  logic abort_write;
  logic counter_read;
  logic [$clog2(COUNTERS)-1:0] counter;

  assign access = i_psel && i_penable;
  assign done = access && i_pready;
  // btn_fh maps the HARQ counters of stream 0
  assign stat_read = !i_pwrite && (i_paddr[WORD_OFFSET_W-1:0] == '0)
      && ((i_paddr & STAT_WINDOW_MASK) == REG_STAT_BASE)
      && ((32'(i_paddr[STAT_COUNTER_LSB+:STAT_COUNTER_W]) < STAT_COUNTERS)
          || (HARQ && !i_paddr[STAT_STREAM_BIT]));
  assign ct_access = (i_paddr[WORD_OFFSET_W-1:0] == '0) && (!i_pwrite || (i_pstrb == 4'hF))
      && ((i_paddr == REG_CT_WSEL) || (i_paddr == REG_COMMIT) || (i_paddr == REG_COMMIT_STS)
          || ((i_paddr & CODE_WINDOW_MASK) == REG_CODE_BASE)
          || ((i_paddr & MCS_WINDOW_MASK) == REG_MCS_ACTIVE_BASE) || i_paddr[CT_DATA_BIT]);
  assign local_access = !stat_read && !ct_access;
  assign snap_write = i_pwrite && (i_paddr == REG_STAT_SNAP) && (i_pstrb == 4'hF)
      && (i_pwdata == 32'd1);
  assign abort_write = i_pwrite && (i_paddr == REG_ING_ABORT) && (i_pstrb == 4'hF)
      && (i_pwdata[31:NUM_STREAMS] == '0);
  assign counter_read = !i_pwrite && (i_paddr >= REG_HDR_DROP0) && (i_paddr <= REG_LEN_ERR1)
      && (i_paddr[WORD_OFFSET_W-1:0] == '0);
  assign counter = i_paddr[COUNTER_LSB+:$clog2(COUNTERS)];

  // ERROR COUNTS
  // A read returns the count of the cycle before its PREADY cycle.
  logic [COUNTERS-1:0]       events;
  logic [COUNTERS-1:0][31:0] count_r;
  logic [COUNTERS-1:0][31:0] count_read_r;

  assign events = {i_len_err, i_hdr_err};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r      <= '0;
      count_read_r <= '0;
    end else begin
      for (int k = 0; k < COUNTERS; k++) begin
        count_r[k] <= count_r[k] + 32'(events[k]);
      end
      count_read_r <= count_r;
    end
  end

  // SNAPSHOT DISTANCE AND WAIT STATES
  logic [ GAP_W-1:0] gap_r;
  logic [WAIT_W-1:0] waits_r;
  logic              waiting_r;
  logic              near_r;
  logic              near;
  logic [WAIT_W-1:0] max_waits;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r     <= '1;
      waits_r   <= '0;
      waiting_r <= 1'b0;
      near_r    <= 1'b0;
    end else begin
      if (done && snap_write) begin
        gap_r <= GAP_W'(1);
      end else if (gap_r != '1) begin
        gap_r <= gap_r + 1'b1;
      end
      waits_r   <= (access && !i_pready) ? waits_r + 1'b1 : '0;
      waiting_r <= access && !i_pready;
      near_r    <= near;
    end
  end

  assign near      = waiting_r ? near_r : (32'(gap_r) < SNAP_WINDOW);
  assign max_waits = near ? WAIT_W'(SNAP_WAITS) : WAIT_W'(STAT_WAITS);

  // CODE-TABLE REQUEST AND SHADOW MAPS
  logic run_r;
  logic req_hold_r;
  mcs_entry_t entry;
  logic shadow_ok;

  always_ff @(posedge i_clk) begin
    run_r      <= i_rst_n;
    req_hold_r <= i_rst_n && i_ct_req && !i_ct_ack;
  end

  always_comb begin
    shadow_ok = 1'b1;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int e = 0; e < MCS_ENTRIES; e++) begin
        entry = i_map_shadow[s][e];
        if (entry.valid && ((entry.shorten[2:0] != '0) || (32'(entry.shorten) > MAX_SHORTEN)
            || (entry.max_iter == '0) || (32'(entry.max_iter) > MAX_ITER)
            || (32'(entry.code) >= NUM_CODES))) begin
          shadow_ok = 1'b0;
        end
      end
    end
  end

  // ASSERTIONS
  a_error_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done && counter_read |-> !i_pslverr && (i_prdata == count_read_r[counter]));

  a_snapshot_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snapshot == (done && snap_write));

  a_stat_waits_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      access && stat_read && (waits_r < WAIT_W'(STAT_WAITS)) |-> !i_pready);

  a_stat_waits_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      access && stat_read && (waits_r == max_waits) |-> i_pready);

  a_stat_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done && stat_read |-> i_st_ack && !i_pslverr && (i_prdata == i_st_rdata));

  a_local_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access && local_access |-> i_pready);

  a_ct_ready_at_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      access && ct_access |-> (i_pready == i_ct_ack)
      && (!i_pready || ((i_pslverr == i_ct_err) && (i_prdata == (i_ct_err ? '0 : i_ct_rdata)))));

  a_ct_req_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      access && ct_access |-> i_ct_req);

  a_ct_req_transfer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ct_req |-> access && ct_access
      && ({i_ct_write, i_ct_addr, i_ct_wdata} == {i_pwrite, i_paddr, i_pwdata}));

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    a_shadow_still :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        run_r && (i_ct_req || req_hold_r || i_commit_pending[s]) |-> $stable(
        i_map_shadow[s]
    ));

    a_abort_lookahead :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort[s] == $past(i_abort_next[s]));

    a_abort_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_abort[s] == (done && abort_write && i_pwdata[s]));

    a_win_log2n_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_win_log2n[s]) <= WIN_LOG2_MAX);
  end

  a_shadow_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shadow_ok);

  a_snapshot_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snapshot |=> !i_snapshot);

  a_snapshot_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_snapshot && i_st_req));

  a_st_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_st_req && !i_st_ack |=> i_st_req && $stable(
      {i_st_stream, i_st_entry, i_st_counter}
  ));

  a_win_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r && !$stable(
      i_win_log2n
  ) |-> i_win_restart);

endmodule
