// Register block with the statistics unit behind it, a free APB master and a free code table, for the register block proofs.
module btn_csr_formal
  import btn_pkg::*;
#(
    parameter  int BUILD      = BUILD_TRX,
    parameter  bit HARQ       = 1'b0,
    localparam int Z          = 4,
    localparam int NUM_CORES  = 2,
    localparam int SLOTS      = 2,
    localparam int NUM_CODES  = 2,
    localparam int ROB_DEPTH  = 8,
    localparam int LBUF_OCC_W = 5,
    localparam int ROB_OCC_W  = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB MASTER
    input logic                  i_psel,
    input logic                  i_penable,
    input logic                  i_pwrite,
    input logic [APB_ADDR_W-1:0] i_paddr,
    input logic [          31:0] i_pwdata,
    input logic [           3:0] i_pstrb,
    input logic [           2:0] i_pprot,

    // CODE TABLE
    input logic                   i_ct_ack,
    input logic [           31:0] i_ct_rdata,
    input logic                   i_ct_err,
    input logic [NUM_STREAMS-1:0] i_commit_pending,
    input logic [NUM_STREAMS-1:0] i_commit_landed,

    // INGRESS EVENTS
    input logic [NUM_STREAMS-1:0] i_hdr_err,
    input logic [NUM_STREAMS-1:0] i_len_err,

    // HARQ UNIT
    input logic [HARQ_PROCS-1:0] i_harq_valid,
    input logic                  i_harq_miss,

    // STATUS INPUTS
    input logic [  NUM_CORES-1:0]                 i_core_busy,
    input logic [NUM_STREAMS-1:0][LBUF_OCC_W-1:0] i_lbuf_occupancy,
    input logic [ LBUF_OCC_W-1:0]                 i_lbuf_peak,
    input logic [  ROB_OCC_W-1:0]                 i_rob_occupancy,
    input logic [  ROB_OCC_W-1:0]                 i_rob_peak,
    input logic [NUM_STREAMS-1:0][    ITER_W-1:0] i_gov_limit,

    // STATISTICS EVENTS
    input logic           [NUM_STREAMS-1:0]              i_in_valid,
    input logic           [NUM_STREAMS-1:0]              i_in_ready,
    input logic           [NUM_STREAMS-1:0]              i_in_last,
    input logic           [NUM_STREAMS-1:0][ENTRY_W-1:0] i_in_entry,
    input logic           [NUM_STREAMS-1:0]              i_in_abort,
    input logic                                          i_out_valid,
    input logic                                          i_out_ready,
    input logic                                          i_out_last,
    input egress_status_t                                i_out_status,
    input harq_status_t                                  i_out_harq,
    input logic                                          i_cw_done,
    input logic           [    ENTRY_W-1:0]              i_cw_entry,

    // WATCHED COUNTER, 0 to 3 for HDR_DROP0, HDR_DROP1, LEN_ERR0 and LEN_ERR1
    input logic [1:0] i_watch
);

  localparam int STAT_WAITS = 2;
  localparam int SNAP_WAITS = 4;
  localparam int SNAP_WINDOW = 4;  // first access cycles this close to a snapshot may wait longer
  localparam int GAP_W = 3;
  localparam int WAIT_W = 3;
  localparam int WORD_OFFSET_W = 2;
  localparam logic [15:0] STAT_WINDOW_MASK = 16'hF800;
  localparam logic [15:0] CODE_WINDOW_MASK = 16'hFE00;
  localparam logic [15:0] MCS_WINDOW_MASK = 16'hFF80;
  localparam int CT_DATA_BIT = 15;
  localparam int STAT_COUNTER_LSB = 2;
  localparam int STAT_STREAM_BIT = 10;

  typedef logic [31:0] count_t;

  // RESET IN THE FIRST CYCLE ONLY
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    assume (i_rst_n == started_r);
  end

  // DEVICE UNDER PROOF
  logic                                            pready;
  logic      [              31:0]                  prdata;
  logic                                            pslverr;
  logic                                            irq;
  logic                                            ct_req;
  logic                                            ct_write;
  logic      [    APB_ADDR_W-1:0]                  ct_addr;
  logic      [              31:0]                  ct_wdata;
  mcs_map_t  [   NUM_STREAMS-1:0]                  map_shadow;
  logic                                            early_term;
  logic      [   NUM_STREAMS-1:0]                  abort;
  logic      [   NUM_STREAMS-1:0]                  abort_next;
  logic      [    HARQ_PROCS-1:0]                  harq_flush;
  logic      [     NUM_CORES-1:0]                  core_park;
  gov_cfg_t  [   NUM_STREAMS-1:0]                  gov_cfg;
  disp_cfg_t                                       disp_cfg;
  logic                                            snapshot;
  logic      [   NUM_STREAMS-1:0][ WIN_LOG2_W-1:0] win_log2n;
  logic                                            win_restart;
  logic      [   NUM_STREAMS-1:0][ WIN_MEAN_W-1:0] win_mean;
  logic      [   NUM_STREAMS-1:0][WIN_COUNT_W-1:0] win_count;
  logic      [   NUM_STREAMS-1:0]                  win_done;
  logic                                            st_req;
  logic                                            st_stream;
  logic      [       ENTRY_W-1:0]                  st_entry;
  logic      [STAT_COUNTER_W-1:0]                  st_counter;
  logic                                            st_ack;
  logic      [        STAT_W-1:0]                  st_rdata;

  btn_csr #(
      .Z(Z),
      .BUILD(BUILD),
      .HARQ(HARQ),
      .NUM_CORES(NUM_CORES),
      .SLOTS(SLOTS),
      .NUM_CODES(NUM_CODES),
      .ROB_DEPTH(ROB_DEPTH),
      .LBUF_OCC_W(LBUF_OCC_W),
      .ROB_OCC_W(ROB_OCC_W)
  ) u_csr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_psel(i_psel),
      .i_penable(i_penable),
      .i_pwrite(i_pwrite),
      .i_paddr(i_paddr),
      .i_pwdata(i_pwdata),
      .i_pstrb(i_pstrb),
      .i_pprot(i_pprot),
      .o_pready(pready),
      .o_prdata(prdata),
      .o_pslverr(pslverr),
      .o_irq(irq),
      .o_ct_req(ct_req),
      .o_ct_write(ct_write),
      .o_ct_addr(ct_addr),
      .o_ct_wdata(ct_wdata),
      .i_ct_ack(i_ct_ack),
      .i_ct_rdata(i_ct_rdata),
      .i_ct_err(i_ct_err),
      .o_map_shadow(map_shadow),
      .i_commit_pending(i_commit_pending),
      .i_commit_landed(i_commit_landed),
      .o_early_term(early_term),
      .o_abort(abort),
      .o_abort_next(abort_next),
      .i_hdr_err(i_hdr_err),
      .i_len_err(i_len_err),
      .o_harq_flush(harq_flush),
      .i_harq_valid(i_harq_valid),
      .i_harq_miss(i_harq_miss),
      .o_core_park(core_park),
      .i_core_busy(i_core_busy),
      .i_lbuf_occupancy(i_lbuf_occupancy),
      .i_lbuf_peak(i_lbuf_peak),
      .i_rob_occupancy(i_rob_occupancy),
      .i_rob_peak(i_rob_peak),
      .o_gov_cfg(gov_cfg),
      .i_gov_limit(i_gov_limit),
      .o_disp_cfg(disp_cfg),
      .o_stat_snapshot(snapshot),
      .o_win_log2n(win_log2n),
      .o_win_restart(win_restart),
      .i_win_mean(win_mean),
      .i_win_count(win_count),
      .i_win_done(win_done),
      .o_st_req(st_req),
      .o_st_stream(st_stream),
      .o_st_entry(st_entry),
      .o_st_counter(st_counter),
      .i_st_ack(st_ack),
      .i_st_rdata(st_rdata)
  );

  btn_stat #(
      .BUILD(BUILD),
      .HARQ (HARQ)
  ) u_stat (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_in_valid(i_in_valid),
      .i_in_ready(i_in_ready),
      .i_in_last(i_in_last),
      .i_in_entry(i_in_entry),
      .i_in_abort(i_in_abort),
      .i_out_valid(i_out_valid),
      .i_out_ready(i_out_ready),
      .i_out_last(i_out_last),
      .i_out_status(i_out_status),
      .i_out_harq(i_out_harq),
      .i_cw_done(i_cw_done),
      .i_cw_entry(i_cw_entry),
      .i_snapshot(snapshot),
      .i_win_log2n(win_log2n),
      .i_win_restart(win_restart),
      .o_win_mean(win_mean),
      .o_win_count(win_count),
      .o_win_done(win_done),
      .i_rd_req(st_req),
      .i_rd_stream(st_stream),
      .i_rd_entry(st_entry),
      .i_rd_counter(st_counter),
      .o_rd_ack(st_ack),
      .o_rd_data(st_rdata)
  );

  // APB TRANSFER RECORD
  logic                  setup;
  logic                  access;
  logic                  done;
  logic                  setup_r = 1'b0;
  logic                  waiting_r = 1'b0;
  logic                  write_r;
  logic [APB_ADDR_W-1:0] addr_r;
  logic [          31:0] wdata_r;
  logic [           3:0] strb_r;

  assign setup  = i_psel && !i_penable;
  assign access = i_psel && i_penable;
  assign done   = access && pready;

  always_ff @(posedge i_clk) begin
    setup_r   <= setup;
    waiting_r <= access && !pready;
    write_r   <= i_pwrite;
    addr_r    <= i_paddr;
    wdata_r   <= i_pwdata;
    strb_r    <= i_pstrb;
  end

  // APB MASTER
  // The master follows the APB4 protocol from the first cycle, so a transfer
  // can be set up in the reset cycle but none is under way in it.
  always_comb begin
    if (i_penable) begin
      assume (i_psel);
      assume (setup_r || waiting_r);
    end
    if (setup_r || waiting_r) begin
      assume (access);
      assume ({i_pwrite, i_paddr, i_pwdata, i_pstrb} == {write_r, addr_r, wdata_r, strb_r});
    end

    // the code table answers only a request of its own
    if (i_ct_ack) begin
      assume (ct_req);
    end
  end

  // CODE TABLE
  // A commit becomes pending only in the cycle after the code table
  // acknowledges a request, and reset clears every pending flag.
  logic                   ct_ack_r;
  logic [NUM_STREAMS-1:0] commit_pending_r;

  always_ff @(posedge i_clk) begin
    ct_ack_r         <= i_rst_n && ct_req && i_ct_ack;
    commit_pending_r <= i_rst_n ? i_commit_pending : '0;
  end

  always_comb begin
    if (i_rst_n) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (i_commit_pending[s] && !commit_pending_r[s]) begin
          assume (ct_ack_r);
        end
      end
    end
  end

  // TRANSFER KINDS
  logic stat_read;
  logic ct_access;
  logic local_access;
  logic snap_write;
  logic abort_write;
  logic flush_write;
  logic harq_read;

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
  assign flush_write = HARQ && i_pwrite && (i_paddr == REG_HARQ_FLUSH) && (i_pstrb == 4'hF)
      && (i_pwdata[31:HARQ_PROCS] == '0);
  assign harq_read = !i_pwrite && ((i_paddr == REG_HARQ_FLUSH) || (i_paddr == REG_HARQ_VALID));

  // TRANSFER SET UP IN RESET
  logic reset_setup_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_setup_r <= setup;
    end else if (done) begin
      reset_setup_r <= 1'b0;
    end
  end

  // SNAPSHOT DISTANCE
  // Cycles since the access cycle of the last STAT_SNAP write, saturated.
  // Reset ends the interval without a snapshot, so it leaves no wait behind.
  logic [GAP_W-1:0] gap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= '1;
    end else if (done && snap_write) begin
      gap_r <= GAP_W'(1);
    end else if (gap_r != '1) begin
      gap_r <= gap_r + 1'b1;
    end
  end

  // WAIT STATES
  // Access cycles of the transfer so far with PREADY low.
  logic [WAIT_W-1:0] waits_r;
  logic              near_r;
  logic              near;
  logic [WAIT_W-1:0] max_waits;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waits_r <= '0;
    end else if (access && !pready) begin
      waits_r <= waits_r + 1'b1;
    end else begin
      waits_r <= '0;
    end
    near_r <= near;
  end

  assign near      = waiting_r ? near_r : (32'(gap_r) < SNAP_WINDOW);
  assign max_waits = near ? WAIT_W'(SNAP_WAITS) : WAIT_W'(STAT_WAITS);

  // ERROR COUNTER OF THE WATCHED REGISTER
  // An event reported in a reset cycle is not counted, because reset clears
  // the counters.
  logic   [           1:0] watch_r;
  logic                    watch_stream;
  logic                    watch_len;
  logic   [APB_ADDR_W-1:0] watch_addr;
  logic                    watch_event;
  count_t                  count_r;
  count_t                  count_read_r;

  always_ff @(posedge i_clk) begin
    watch_r <= i_watch;
  end

  always_comb begin
    if (started_r) begin
      assume (i_watch == watch_r);
    end
  end

  assign watch_stream = i_watch[0];
  assign watch_len    = i_watch[1];
  assign watch_addr   = REG_HDR_DROP0 + APB_ADDR_W'({i_watch, 2'b00});
  assign watch_event  = watch_len ? i_len_err[watch_stream] : i_hdr_err[watch_stream];

  // A read returns the count of the cycle before its PREADY cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r      <= '0;
      count_read_r <= '0;
    end else begin
      count_r      <= count_r + count_t'(watch_event);
      count_read_r <= count_r;
    end
  end

  // STATISTICS READ STATE
  // The helper invariants follow the read through btn_stat and bound how long
  // updates of the ending interval keep the update units busy.
  localparam int UNITS = 2 * NUM_STREAMS;

  logic             live;
  logic             rd_data;
  logic             rd_ack;
  logic [UNITS-1:0] a_busy;
  logic [UNITS-1:0] b_busy;
  logic [UNITS-1:0] c_busy;

  assign live    = u_stat.live_r;
  assign rd_data = u_stat.rd_data_r;
  assign rd_ack  = u_stat.rd_ack_r;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_units
    assign a_busy[2*s] = u_stat.g_stream[s].u_frames.i_valid
        && (u_stat.g_stream[s].u_frames.i_bank != live);
    assign b_busy[2*s] = u_stat.g_stream[s].u_frames.b_valid_r
        && (u_stat.g_stream[s].u_frames.b_bank_r != live);
    assign c_busy[2*s] = u_stat.g_stream[s].u_frames.c_valid_r
        && (u_stat.g_stream[s].u_frames.c_bank_r != live);
    assign a_busy[2*s+1] = u_stat.g_stream[s].u_backpressure.i_valid
        && (u_stat.g_stream[s].u_backpressure.i_bank != live);
    assign b_busy[2*s+1] = u_stat.g_stream[s].u_backpressure.b_valid_r
        && (u_stat.g_stream[s].u_backpressure.b_bank_r != live);
    assign c_busy[2*s+1] = u_stat.g_stream[s].u_backpressure.c_valid_r
        && (u_stat.g_stream[s].u_backpressure.c_bank_r != live);
  end

  // RECORDS FOR THE INGRESS AND CODE TABLE RULES
  // The look-ahead copy has no reset, because a write set up in the last
  // reset cycle aborts in the first cycle after it.
  logic     [NUM_STREAMS-1:0] abort_next_r;
  logic                       req_hold_r;
  mcs_map_t [NUM_STREAMS-1:0] shadow_prev_r;

  always_ff @(posedge i_clk) begin
    abort_next_r  <= abort_next;
    req_hold_r    <= i_rst_n && ct_req && !i_ct_ack;
    shadow_prev_r <= map_shadow;
  end

  // RECORDS FOR THE STATISTICS RULES
  logic                                      snapshot_r;
  logic                                      st_wait_r;
  logic                                      st_stream_r;
  logic [       ENTRY_W-1:0]                 st_entry_r;
  logic [STAT_COUNTER_W-1:0]                 st_counter_r;
  logic [   NUM_STREAMS-1:0][WIN_LOG2_W-1:0] win_log2n_r;
  logic                                      reset_done_r = 1'b0;

  always_ff @(posedge i_clk) begin
    reset_done_r <= i_rst_n;
    snapshot_r   <= i_rst_n && snapshot;
    st_wait_r    <= i_rst_n && st_req && !st_ack;
    st_stream_r  <= st_stream;
    st_entry_r   <= st_entry;
    st_counter_r <= st_counter;
    win_log2n_r  <= win_log2n;
  end

  // HARQ STATUS AND MISS CAUSE
  // HARQ_VALID is read in the setup cycle, or in the PREADY cycle for a
  // transfer set up in the last reset cycle. A miss sets IRQ bit 8 unless reset is low, and
  // an accepted W1C write clears it unless a miss comes in the same cycle.
  logic [HARQ_PROCS-1:0] harq_valid_r;
  logic                  miss_cause_r;
  logic                  miss_clear;

  assign miss_clear = done && i_pwrite && (i_paddr == REG_IRQ_STATUS) && (i_pstrb == 4'hF)
      && (i_pwdata[31:IRQ_FH_W] == '0) && i_pwdata[IRQ_HARQ_MISS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      miss_cause_r <= 1'b0;
    end else begin
      miss_cause_r <= i_harq_miss || (miss_cause_r && !miss_clear);
    end
    harq_valid_r <= i_harq_valid;
  end

  // PROPERTIES
  count_t counter_stored;

  assign counter_stored = watch_len ? u_csr.len_err_r[watch_stream] : u_csr.hdr_drop_r[watch_stream];

  always_comb begin
    if (i_rst_n) begin
      // a read of the watched register returns its count of the cycle before the PREADY cycle
      if (done && !i_pwrite && (i_paddr == watch_addr)) begin
        assert (!pslverr);
        assert (prdata == count_read_r);
      end

      // the snapshot comes in the access cycle of a STAT_SNAP write of 1 and at no other time
      assert (snapshot == (done && snap_write));

      // a STAT read waits two cycles, or up to four right after a snapshot
      if (access && stat_read) begin
        if (waits_r == max_waits) begin
          assert (pready);
        end
        if (waits_r < WAIT_W'(STAT_WAITS)) begin
          assert (!pready);
        end
        if (pready) begin
          assert (!pslverr);
          assert (prdata == st_rdata);
        end
      end

      // every other register outside the code table answers at once
      if (access && local_access) begin
        assert (pready);
      end

      // a code-table access ends in the cycle of its acknowledge, and its
      // request is up from the first access cycle
      if (access && ct_access) begin
        assert (pready == i_ct_ack);
        assert (ct_req);
        if (pready) begin
          assert (pslverr == i_ct_err);
          assert (prdata == (i_ct_err ? '0 : i_ct_rdata));
        end
      end

      // a code-table request holds its transfer until the acknowledge
      if (req_hold_r) begin
        assert (ct_req);
      end
      if (ct_req) begin
        assert (access && ct_access);
        assert ({ct_write, ct_addr, ct_wdata} == {i_pwrite, i_paddr, i_pwdata});
      end

      // no shadow map changes during a code-table access or while its commit is
      // pending, from the end of reset on
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (reset_done_r && (ct_req || req_hold_r || i_commit_pending[s])) begin
          assert (map_shadow[s] == shadow_prev_r[s]);
        end
      end

      // an abort follows its look-ahead and comes exactly with an accepted ING_ABORT write
      for (int s = 0; s < NUM_STREAMS; s++) begin
        assert (abort[s] == abort_next_r[s]);
        assert (abort[s] == (done && abort_write && i_pwdata[s]));
      end

      // a flush comes in the access cycle of an accepted HARQ_FLUSH write and at no other time
      assert (harq_flush == ((done && flush_write) ? i_pwdata[HARQ_PROCS-1:0] : '0));

      // btn_fh reads HARQ_VALID and a zero HARQ_FLUSH, and the other builds refuse both
      if (done && harq_read) begin
        assert (pslverr == !HARQ);
        if (!HARQ || (i_paddr == REG_HARQ_FLUSH)) begin
          assert (prdata == '0);
        end else begin
          assert (prdata == 32'(reset_done_r ? harq_valid_r : i_harq_valid));
        end
      end
      if (done && i_pwrite && (i_paddr == REG_HARQ_VALID)) begin
        assert (pslverr);
      end
      if (done && i_pwrite && (i_paddr == REG_HARQ_FLUSH) && !HARQ) begin
        assert (pslverr);
      end

      // snapshots at least two cycles apart and never with a STAT request
      assert (!(snapshot && snapshot_r));
      assert (!(snapshot && st_req));

      // a STAT request holds its address until the acknowledge
      if (st_wait_r) begin
        assert (st_req);
        assert ({st_stream, st_entry, st_counter} == {st_stream_r, st_entry_r, st_counter_r});
      end

      // window lengths in range, changed only with the restart
      for (int s = 0; s < NUM_STREAMS; s++) begin
        assert (32'(win_log2n[s]) <= WIN_LOG2_MAX);
      end
      if (reset_done_r && (win_log2n != win_log2n_r)) begin
        assert (win_restart);
      end

      // a valid shadow entry is in range
      for (int s = 0; s < NUM_STREAMS; s++) begin
        for (int e = 0; e < MCS_ENTRIES; e++) begin
          if (map_shadow[s][e].valid) begin
            assert (map_shadow[s][e].shorten[2:0] == '0);
            assert (32'(map_shadow[s][e].shorten) <= max_shorten(Z));
            assert (map_shadow[s][e].max_iter != '0);
            assert (32'(map_shadow[s][e].max_iter) <= MAX_ITER);
            assert (32'(map_shadow[s][e].code) < NUM_CODES);
          end
        end
      end

      // helper invariants
      assert (count_r == counter_stored);
      if (u_csr.local_write_r && (u_csr.addr_r == REG_HARQ_FLUSH)) begin
        assert (done && (i_paddr == u_csr.addr_r) && (i_pwdata == u_csr.wdata_r));
      end
      if (HARQ && u_csr.pready_r && !u_csr.reset_take_r && !u_csr.write_r
          && (u_csr.addr_r == REG_HARQ_VALID)) begin
        assert (u_csr.prdata_r == 32'(harq_valid_r));
      end
      if (reset_done_r) begin
        assert (!u_csr.reset_take_r);
      end else begin
        assert (u_csr.reset_take_r == u_csr.pready_r);
      end
      if (!waiting_r) begin
        assert (waits_r == '0);
      end
      if (waiting_r && stat_read) begin
        assert (waits_r <= max_waits);
      end
      assert (st_req == (access && stat_read));
      if (!access) begin
        assert (!pready);
      end
      assert (gap_r != '0);
      if (a_busy != '0) begin
        assert (gap_r == GAP_W'(1));
      end
      if (b_busy != '0) begin
        assert (gap_r <= GAP_W'(2));
      end
      if (c_busy != '0) begin
        assert (gap_r <= GAP_W'(3));
      end
      if (waiting_r && stat_read && near) begin
        assert (32'(gap_r) >= 32'(waits_r) + 2);
        assert (32'(gap_r) <= 32'(waits_r) + 3);
      end
      if (waiting_r && stat_read && !near) begin
        assert ((gap_r == '1) || (32'(gap_r) >= 32'(waits_r) + 4));
      end
      if (waiting_r && stat_read && !rd_data && !rd_ack) begin
        assert (gap_r <= GAP_W'(4));
      end
      if (rd_data) begin
        assert (access && stat_read && (waits_r != '0) && !rd_ack);
        assert ((waits_r == WAIT_W'(1)) || (gap_r <= GAP_W'(5)));
      end
      if (rd_ack) begin
        assert (access && stat_read && (waits_r >= WAIT_W'(2)));
        assert ((waits_r == WAIT_W'(2)) || (gap_r <= GAP_W'(6)));
      end
    end
  end

  // MISS CAUSE
  if (HARQ) begin : g_miss
    always_comb begin
      if (i_rst_n) begin
        assert (u_csr.irq_status_r[IRQ_HARQ_MISS] == miss_cause_r);
      end
    end
  end

  // REACHABILITY
`ifdef FORMAL_COVER
  always_comb begin
    if (i_rst_n) begin
      cover (done && !i_pwrite && (i_paddr == REG_HDR_DROP0) && (prdata != '0));
      cover (done && !i_pwrite && (i_paddr == REG_HDR_DROP1) && (prdata != '0));
      cover (done && !i_pwrite && (i_paddr == REG_LEN_ERR0) && (prdata != '0));
      cover (done && !i_pwrite && (i_paddr == REG_LEN_ERR1) && (prdata != '0));
      cover (done && stat_read && (waits_r == WAIT_W'(SNAP_WAITS)));
      cover (done && stat_read && (waits_r == WAIT_W'(STAT_WAITS)) && near);
      cover (done && stat_read && reset_setup_r);
      cover (done && ct_access && (waits_r == WAIT_W'(4)));
      cover (done && ct_access && reset_setup_r);
      cover (abort[1]);
      if (HARQ) begin
        cover (harq_flush == '1);
        cover (done && !i_pwrite && (i_paddr == REG_HARQ_VALID) && (prdata != '0));
        cover (done && stat_read && (i_paddr[STAT_COUNTER_LSB+:STAT_COUNTER_W] == 4'd15));
        cover (miss_cause_r && irq);
      end
      cover ((abort != '0) && reset_setup_r);
      cover (map_shadow[1][0].valid && (32'(map_shadow[1][0].shorten) == max_shorten(Z)));
      cover (done && pslverr && i_pwrite && (i_paddr == (REG_MCS_SHADOW_BASE + 16'(REG_MCS_STREAM_STRIDE)))
             && (i_pstrb == 4'hF) && (i_pwdata == 32'd0) && i_commit_pending[1]);
    end
  end
`endif

endmodule
