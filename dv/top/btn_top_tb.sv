module btn_top_tb;
  import btn_pkg::*;
  import btn_tb_pkg::*;

  parameter int Z = 16;
  parameter int NUM_CORES = 8;

`ifdef TB_RX2
  localparam int NUM_PORTS = 2;
  localparam int LANES = 4 * Z;
`else
  localparam int NUM_PORTS = 1;
  localparam int LANES = 8 * Z;
`endif
`ifdef TB_FH
  localparam bit HARQ = 1'b1;
  localparam int IN_USER_W = TUSER_FH_IN_W;
  localparam int OUT_USER_W = TUSER_FH_OUT_W;
  localparam int COUNTERS_PER_ENTRY = STAT_FH_COUNTERS;
`else
  localparam bit HARQ = 1'b0;
  localparam int IN_USER_W = TUSER_IN_W;
  localparam int OUT_USER_W = TUSER_OUT_W;
  localparam int COUNTERS_PER_ENTRY = STAT_COUNTERS;
`endif
  localparam int IN_W = 5 * LANES;
  localparam int KEEP_W = IN_W / 8;
  localparam int OUT_W = 16 * Z;
  localparam int OUT_KEEP_W = OUT_W / 8;
  localparam int FRAME_OUT_W = 3 * OUT_W;
  localparam int APB_TIMEOUT = 2000;
  localparam logic [7:0] CORE_MASK = 8'((1 << NUM_CORES) - 1);
  // A first beat held this long waits for the egress, because every decode ends sooner
  localparam int STEP_HOLD = 400;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  // PORT SIGNALS
  logic              in_valid [NUM_PORTS];
  logic              in_ready [NUM_PORTS];
  logic [IN_W-1:0]   in_data  [NUM_PORTS];
  logic [KEEP_W-1:0] in_keep  [NUM_PORTS];
  logic              in_last  [NUM_PORTS];
  logic [IN_USER_W-1:0] in_user [NUM_PORTS];

  logic                  out_valid;
  logic                  out_ready = 1'b0;
  logic [OUT_W-1:0]      out_data;
  logic [OUT_KEEP_W-1:0] out_keep;
  logic                  out_last;
  logic [OUT_USER_W-1:0] out_user;

  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0]  pstrb = '0;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
  logic        irq;

  // ENCODER SIGNALS
  localparam int ENC_W = 16 * Z;
  localparam int CW_W = 8 * Z;
  logic             enc_valid = 1'b0;
  logic             enc_ready;
  logic [ENC_W-1:0] enc_data = '0;
  logic [ENC_W/8-1:0] enc_keep = '0;
  logic             enc_last = 1'b0;
  logic [4:0]       enc_user = '0;
  logic             cw_valid;
  logic             cw_ready = 1'b0;
  logic [CW_W-1:0]  cw_data;
  logic [CW_W/8-1:0] cw_keep;
  logic             cw_last;
  logic [5:0]       cw_user;

  initial begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      in_valid[p] = 1'b0;
      in_data[p] = '0;
      in_keep[p] = '0;
      in_last[p] = 1'b0;
      in_user[p] = '0;
    end
  end

  // DESIGN UNDER TEST
`ifdef TB_RX2
  btn_rx2 #(
      .Z        (Z),
      .NUM_CORES(NUM_CORES)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_llr0_tvalid (in_valid[0]),
      .o_llr0_tready (in_ready[0]),
      .i_llr0_tdata  (in_data[0]),
      .i_llr0_tkeep  (in_keep[0]),
      .i_llr0_tlast  (in_last[0]),
      .i_llr0_tuser  (in_user[0]),
      .i_llr1_tvalid (in_valid[1]),
      .o_llr1_tready (in_ready[1]),
      .i_llr1_tdata  (in_data[1]),
      .i_llr1_tkeep  (in_keep[1]),
      .i_llr1_tlast  (in_last[1]),
      .i_llr1_tuser  (in_user[1]),
      .o_out_tvalid  (out_valid),
      .i_out_tready  (out_ready),
      .o_out_tdata   (out_data),
      .o_out_tkeep   (out_keep),
      .o_out_tlast   (out_last),
      .o_out_tuser   (out_user),
      .i_psel        (psel),
      .i_penable     (penable),
      .i_pwrite      (pwrite),
      .i_paddr       (paddr),
      .i_pwdata      (pwdata),
      .i_pstrb       (pstrb),
      .i_pprot       (3'b000),
      .o_pready      (pready),
      .o_prdata      (prdata),
      .o_pslverr     (pslverr),
      .o_irq         (irq)
  );
  assign enc_ready = 1'b0;
  assign cw_valid  = 1'b0;
  assign cw_data   = '0;
  assign cw_keep   = '0;
  assign cw_last   = 1'b0;
  assign cw_user   = '0;
`else
`ifdef TB_FH
  btn_fh #(
`else
  btn_trx #(
`endif
      .Z        (Z),
      .NUM_CORES(NUM_CORES)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_llr_tvalid (in_valid[0]),
      .o_llr_tready (in_ready[0]),
      .i_llr_tdata  (in_data[0]),
      .i_llr_tkeep  (in_keep[0]),
      .i_llr_tlast  (in_last[0]),
      .i_llr_tuser  (in_user[0]),
      .o_out_tvalid (out_valid),
      .i_out_tready (out_ready),
      .o_out_tdata  (out_data),
      .o_out_tkeep  (out_keep),
      .o_out_tlast  (out_last),
      .o_out_tuser  (out_user),
      .i_enc_tvalid (enc_valid),
      .o_enc_tready (enc_ready),
      .i_enc_tdata  (enc_data),
      .i_enc_tkeep  (enc_keep),
      .i_enc_tlast  (enc_last),
      .i_enc_tuser  (enc_user),
      .o_cw_tvalid  (cw_valid),
      .i_cw_tready  (cw_ready),
      .o_cw_tdata   (cw_data),
      .o_cw_tkeep   (cw_keep),
      .o_cw_tlast   (cw_last),
      .o_cw_tuser   (cw_user),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (3'b000),
      .o_pready     (pready),
      .o_prdata     (prdata),
      .o_pslverr    (pslverr),
      .o_irq        (irq)
  );
`endif

  // TEST STATE
  string   test_dir;
  longint  cycle = 0;
  longint  timeout_cycles = 2_000_000;
  int      errors = 0;
  int      phase = 0;
  bit      gov_present = 1'b0;
  bit      finished = 1'b0;
  tb_rng   sink_rng;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors >= 20) begin
      $display("TEST FAILED (%0d errors, stopped)", errors);
      $fatal(1, "too many errors");
    end
  endfunction

  // RESET CHECKS
  logic rst_low_r = 1'b0;  // reset sampled low at the previous edge
  logic first_fire [NUM_PORTS];
  logic first_valid [NUM_PORTS];

  always @(posedge clk) begin
    rst_low_r <= !rst_n;
  end

  // Outputs are checked from the second reset cycle on, when the reset has been sampled
  a_reset_quiet :
  assert property (@(posedge clk) (!rst_n && rst_low_r) |-> (!out_valid && !pready))
  else fail("egress TVALID or PREADY high during reset");

  a_enc_quiet :
  assert property (@(posedge clk) (!rst_n && rst_low_r) |-> (!enc_ready && !cw_valid))
  else fail("encoder TREADY or coded TVALID high during reset");

  a_no_enc_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(enc_valid && enc_ready) && !(cw_valid && cw_ready))
  else fail("encoder beat transferred at a clock edge in reset");

  // A handshake at any clock edge in reset, the first one included, is a transfer in reset
  a_no_egress_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(out_valid && out_ready))
  else fail("egress beat transferred at a clock edge in reset");

  a_no_apb_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(psel && penable && pready))
  else fail("APB access completed at a clock edge in reset");

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_checks
    a_ready_in_reset :
    assert property (@(posedge clk) (!rst_n && rst_low_r) |-> !in_ready[p])
    else fail($sformatf("port %0d TREADY high during reset", p));

    a_no_beat_in_reset :
    assert property (@(posedge clk) !rst_n |-> !(in_valid[p] && in_ready[p]))
    else fail($sformatf("port %0d beat accepted at a clock edge in reset", p));
  end

  // EGRESS HOLD CHECK
  logic                  out_stall_r = 1'b0;
  logic [OUT_W-1:0]      out_data_r;
  logic [OUT_KEEP_W-1:0] out_keep_r;
  logic                  out_last_r;
  logic [OUT_USER_W-1:0] out_user_r;

  always @(posedge clk) begin
    if (rst_n && out_stall_r) begin
      if (!out_valid || out_data !== out_data_r || out_keep !== out_keep_r ||
          out_last !== out_last_r || out_user !== out_user_r)
        fail("egress changed while TREADY was low");
    end
    out_stall_r <= rst_n && out_valid && !out_ready;
    out_data_r  <= out_data;
    out_keep_r  <= out_keep;
    out_last_r  <= out_last;
    out_user_r  <= out_user;
  end

  // SOURCE MONITOR
  logic   in_fire_r [NUM_PORTS];
  logic   first_wait_r [NUM_PORTS];
  bit     src_first_beat [NUM_PORTS];
  int     tlast_count [NUM_PORTS];
  longint first_tlast [NUM_PORTS];
  longint last_tlast [NUM_PORTS];
  longint low_count [NUM_PORTS];
  longint low_at_last [NUM_PORTS];
  longint stall_count [NUM_PORTS];
  int     wait_cycles [NUM_PORTS];

  initial begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      in_fire_r[p] = 1'b0;
      first_wait_r[p] = 1'b0;
      src_first_beat[p] = 1'b0;
      tlast_count[p] = 0;
      first_tlast[p] = 0;
      last_tlast[p] = 0;
      low_count[p] = 0;
      low_at_last[p] = 0;
      stall_count[p] = 0;
      wait_cycles[p] = 0;
      first_fire[p] = 1'b0;
      first_valid[p] = 1'b0;
    end
  end

  // APB MONITOR
  logic        apb_done_r = 1'b0;
  logic [31:0] apb_rdata_r;
  logic        apb_err_r;
  int          apb_waits = 0;

  // EXPECTED FRAME WITH ITS LENGTH
  class tb_expect_bits extends tb_expect;
    int bits;  // information bits K - S
  endclass

  // LATENCY AND SCOREBOARD STATE
  longint     latency_queue [2][$];
  longint     latency_max [2];
  longint     latency_sum [2];
  int         latency_count [2];
  tb_expect   expected [2][$];
  int         checked [2];
  int         mismatches = 0;
  tb_out_beat current [$];
  int         egress_order [$];  // stream of each delivered frame since ORDER_MARK

  initial begin
    for (int s = 0; s < 2; s++) begin
      latency_max[s] = 0;
      latency_sum[s] = 0;
      latency_count[s] = 0;
      checked[s] = 0;
    end
  end

  function automatic string status_text(logic [STATUS_W-1:0] status);
    string text;
    text = $sformatf("stream %0d entry %0d flips %0d iter %0d parity %0d gov %0d len %0d",
                     status[0], status[4:1], status[16:5], status[20:17], status[21],
                     status[22], status[23]);
    if (HARQ)
      text = {text, $sformatf(" process %0d combined %0d miss %0d count %0d", status[27:24],
                              status[28], status[29], status[31:30])};
    return text;
  endfunction

  // The rest of a kept last byte carries no information bit and is not checked
  function automatic logic [FRAME_OUT_W-1:0] info_mask(int bits);
    logic [FRAME_OUT_W-1:0] mask = '0;
    for (int i = 0; i < FRAME_OUT_W; i++) mask[i] = i < bits;
    return mask;
  endfunction

  // SCOREBOARD
  function automatic void check_frame();
    tb_expect               exp;
    tb_expect_bits          frame;
    int                     stream;
    logic [STATUS_W-1:0]    seen_status;
    logic [FRAME_OUT_W-1:0] seen_data = '0;
    logic [FRAME_OUT_W-1:0] want_data;
    logic [FRAME_OUT_W-1:0] mask;
    logic [STATUS_W-1:0]    want_status;
    int                     seen_iter;
    bit                     ok = 1'b1;

    seen_status = current[0].user;
    stream = int'(seen_status[0]);
    if (expected[stream].size() == 0) begin
      fail($sformatf("unexpected egress frame: %s", status_text(seen_status)));
      mismatches++;
      return;
    end
    exp = expected[stream].pop_front();
    checked[stream]++;

    // Beats, keep and last
    if (current.size() != exp.beats) begin
      fail($sformatf("stream %0d frame %0d: %0d beats, expected %0d", stream, exp.index,
                     current.size(), exp.beats));
      ok = 1'b0;
    end
    for (int b = 0; b < current.size(); b++) begin
      logic [OUT_KEEP_W-1:0] want_keep;
      want_keep = (b == exp.beats - 1) ? exp.last_keep[OUT_KEEP_W-1:0] : '1;
      if (b < exp.beats && current[b].keep !== want_keep) begin
        fail($sformatf("stream %0d frame %0d beat %0d: TKEEP %h, expected %h", stream, exp.index,
                       b, current[b].keep, want_keep));
        ok = 1'b0;
      end
      if (b < 3) seen_data[b*OUT_W+:OUT_W] = current[b].data[OUT_W-1:0];
    end

    // Status and data, against the iteration count the status reports
    void'($cast(frame, exp));
    mask = info_mask(frame.bits);
    want_status = exp.status;
    want_data = exp.data[FRAME_OUT_W-1:0];
    seen_iter = int'(seen_status[20:17]);
    // A frame stopped early by the iteration limit is checked against the model's
    // state after the iterations it ran. Its last iteration may have been clean
    // (early termination off), and then it is no governor cut.
    if (seen_status !== want_status && seen_iter < int'(want_status[20:17])) begin
      if (!gov_present)
        fail($sformatf("stream %0d frame %0d: stopped early with no governor built", stream,
                       exp.index));
      foreach (exp.history[h]) begin
        if (exp.history[h].iteration == seen_iter) begin
          want_data = exp.history[h].data[FRAME_OUT_W-1:0];
          want_status[16:5] = 12'(exp.history[h].flips);
          want_status[20:17] = 4'(seen_iter);
          want_status[21] = exp.history[h].clean;
          want_status[22] = !exp.history[h].clean;
        end
      end
      if (seen_iter < 2) fail("stopped by the governor below two iterations");
    end
    if (seen_status !== want_status) begin
      fail($sformatf("stream %0d frame %0d status: %s", stream, exp.index,
                     status_text(seen_status)));
      $display("        expected: %s", status_text(want_status));
      ok = 1'b0;
    end
    if ((seen_data & mask) !== (want_data & mask)) begin
      int wrong = 0;
      for (int i = 0; i < FRAME_OUT_W; i++) if (mask[i] && seen_data[i] !== want_data[i]) wrong++;
      fail($sformatf("stream %0d frame %0d: %0d information bits differ", stream, exp.index,
                     wrong));
      ok = 1'b0;
    end
    if (!ok) mismatches++;

    // Latency from the last LLR accepted
    if (latency_queue[stream].size() > 0) begin
      longint latency;
      latency = current[current.size()-1].cycle - latency_queue[stream].pop_front();
      latency_count[stream]++;
      latency_sum[stream] += latency;
      if (latency > latency_max[stream]) latency_max[stream] = latency;
    end
  endfunction

  function automatic void egress_beat();
    tb_out_beat beat = new();
    beat.data = '0;
    beat.keep = '0;
    beat.data[OUT_W-1:0] = out_data;
    beat.keep[OUT_KEEP_W-1:0] = out_keep;
    beat.last = out_last;
    beat.user = STATUS_W'(out_user);
    beat.cycle = cycle;
    if (current.size() > 0 && beat.user !== current[0].user)
      fail($sformatf("TUSER changed within a frame: %h then %h", current[0].user, out_user));
    current.push_back(beat);
    if (out_last) begin
      egress_order.push_back(int'(out_user[0]));
      check_frame();
      current.delete();
    end else if (current.size() > 3) begin
      fail("egress frame longer than three beats");
      current.delete();
    end
  endfunction

  // CYCLE MONITOR
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (cycle > timeout_cycles && !finished) begin
      $display("ERROR cycle %0d: watchdog expired", cycle);
      $display("TEST FAILED (hang)");
      $fatal(1, "watchdog");
    end

    // Egress
    if (rst_n && out_valid && out_ready) egress_beat();

    // Ingress
    for (int p = 0; p < NUM_PORTS; p++) begin
      in_fire_r[p] <= rst_n && in_valid[p] && in_ready[p];
      first_wait_r[p] <= rst_n && in_valid[p] && !in_ready[p] && src_first_beat[p];
      if (rst_n && in_valid[p] && !in_ready[p]) stall_count[p]++;
      if (rst_n && tlast_count[p] > 0 && !in_ready[p]) low_count[p]++;
      if (rst_n && in_valid[p] && in_ready[p] && in_last[p]) begin
        if (tlast_count[p] == 0) first_tlast[p] = cycle;
        last_tlast[p] = cycle;
        low_at_last[p] = low_count[p];
        tlast_count[p]++;
      end
      if (rst_n && rst_low_r) begin
        first_fire[p]  <= in_valid[p] && in_ready[p];
        first_valid[p] <= in_valid[p];
      end
    end

    // APB
    apb_done_r <= rst_n && psel && penable && pready;
    apb_rdata_r <= prdata;
    apb_err_r <= pslverr;
    if (rst_n && psel && penable && !pready) apb_waits++;
  end

  // APB TASKS
  int apb_waits_at[logic [15:0]];  // wait states of the last access to each address

  function automatic bit code_table_address(logic [15:0] addr);
    return addr == REG_CT_WSEL || addr == REG_COMMIT || addr == REG_COMMIT_STS ||
        (addr >= 16'h0200 && addr < 16'h0400) || (addr >= 16'h0500 && addr < 16'h0600) ||
        (addr >= REG_STAT_BASE && addr < 16'h1800) || addr >= 16'h8000;
  endfunction

  task automatic apb_transfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                              input logic [3:0] strb, output logic [31:0] rdata,
                              output logic err);
    int waits = 0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? strb : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    forever begin
      @(negedge clk);
      if (apb_done_r) break;
      waits++;
      if (waits > APB_TIMEOUT) begin
        fail($sformatf("APB access to %h never completed", addr));
        break;
      end
    end
    rdata   = apb_rdata_r;
    err     = apb_err_r;
    psel    = 1'b0;
    penable = 1'b0;
    apb_waits_at[addr] = waits;
    if (waits > 0 && !code_table_address(addr))
      fail($sformatf("APB access to %h took %0d wait states", addr, waits));
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           input int want_err);
    logic [31:0] rdata;
    logic err;
    apb_transfer(1'b1, addr, data, strb, rdata, err);
    if (want_err >= 0 && err !== want_err[0])
      fail($sformatf("write %h = %h: PSLVERR %0d, expected %0d", addr, data, err, want_err));
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data, output logic err);
    apb_transfer(1'b0, addr, 32'h0, 4'h0, data, err);
  endtask

  // SOURCES
  mailbox #(tb_frame) source_box [NUM_PORTS];
  int released [NUM_PORTS];
  int frames_done [NUM_PORTS];
  int frames_loaded [NUM_PORTS];
  int skip_low [NUM_PORTS];
  int skip_high [NUM_PORTS];

  // Gated beats, index NUM_PORTS for the encoder input. A gated beat waits with TVALID low
  // until the negedge of cycle gate_go, so its handshake can fall in cycle gate_go + 1.
  int     gate_index [NUM_PORTS+1];  // frame whose beat is gated, -1 for none
  bit     gate_last [NUM_PORTS+1];  // its last beat, else its first
  bit     gate_wait [NUM_PORTS+1];
  longint gate_go [NUM_PORTS+1];
  longint gate_accept [NUM_PORTS+1];
  longint gate_end_bp [NUM_PORTS+1];  // backpressure added at the gated beat, -1 for no frame end
  bit     offered_last [NUM_PORTS+1];  // the beat on the port is its frame's last

  // Ingress frame ends and first beats, kept by the statistics monitor
  longint end_at[NUM_PORTS+1];
  longint end_bp[NUM_PORTS+1];  // backpressure added at that end
  longint first_at[NUM_PORTS+1];
  longint first_bp[NUM_PORTS+1];  // stall cycles before that first beat

  initial begin
    for (int p = 0; p <= NUM_PORTS; p++) begin
      gate_index[p] = -1;
      gate_last[p] = 1'b0;
      gate_wait[p] = 1'b0;
      gate_go[p] = -1;
      gate_accept[p] = -1;
      gate_end_bp[p] = -1;
      offered_last[p] = 1'b0;
    end
  end

  function automatic bit gated(int p, tb_frame frame, int b);
    return frame.index == gate_index[p] && (gate_last[p] ? b == frame.beats.size() - 1 : b == 0);
  endfunction

  task automatic gate_hold(int p);
    gate_wait[p] = 1'b1;
    while (gate_go[p] < 0 || cycle < gate_go[p]) @(negedge clk);
    gate_wait[p]  = 1'b0;
    gate_index[p] = -1;
    gate_go[p]    = -1;
  endtask

  function automatic bit skipped(int p, tb_frame frame);
    return frame.token >= skip_low[p] && frame.token <= skip_high[p];
  endfunction

  task automatic drive_idle(int p);
    in_valid[p] = 1'b0;
    in_last[p] = 1'b0;
    src_first_beat[p] = 1'b0;
  endtask

  task automatic source_run(int p);
    tb_frame frame;
    bit held;
    forever begin
      if (source_box[p].num() == 0) drive_idle(p);
      source_box[p].get(frame);

      // Frames of an earlier phase were dropped by a reset
      while ((frame.phase > phase || released[p] < frame.token) && !skipped(p, frame)) begin
        drive_idle(p);
        @(negedge clk);
      end
      if (frame.phase < phase || skipped(p, frame)) begin
        frames_done[p]++;
        continue;
      end

      for (int b = 0; b < frame.beats.size(); b++) begin
        tb_beat beat = frame.beats[b];
        repeat (beat.gap) begin
          drive_idle(p);
          @(negedge clk);
        end
        if (frame.phase != phase) break;
        held = gated(p, frame, b);
        if (held) begin
          drive_idle(p);
          gate_hold(p);
        end
        offered_last[p] = (b == frame.beats.size() - 1);
        in_valid[p] = 1'b1;
        in_data[p] = beat.data[IN_W-1:0];
        in_keep[p] = beat.keep[KEEP_W-1:0];
        in_last[p] = beat.last;
        in_user[p] = beat.user[IN_USER_W-1:0];
        src_first_beat[p] = (b == 0);
        do @(negedge clk); while (!in_fire_r[p] && frame.phase == phase);
        if (frame.phase != phase) break;
        if (held) begin
          gate_accept[p] = cycle;
          gate_end_bp[p] = (end_at[p] == cycle) ? end_bp[p] : -1;
        end
        if (b == frame.beats.size() - 1 && frame.expect_out)
          latency_queue[frame.stream].push_back(cycle);
      end
      frames_done[p]++;
    end
  endtask

  // SINK
  int  sink_prob = 100;
  int  burst_period = 0;
  int  burst_len = 0;
  bit  sink_hold = 1'b0;
  longint sink_force_cycle = -1;  // ready in this one cycle whatever the hold
  int  sink_pat_len = 0;  // a fixed ready pattern of this many cycles replaces sink_prob
  logic [63:0] sink_pat = '0;

  task automatic sink_run();
    int burst_left = 0;
    int since_burst = 0;
    forever begin
      @(negedge clk);
      since_burst++;
      if (burst_period > 0 && since_burst >= burst_period) begin
        since_burst = 0;
        burst_left  = burst_len;
      end
      if (cycle == sink_force_cycle) out_ready = 1'b1;
      else if (sink_hold || burst_left > 0) out_ready = 1'b0;
      else if (sink_pat_len > 0) out_ready = sink_pat[cycle%sink_pat_len];
      else out_ready = (sink_rng.range(0, 99) < sink_prob);
      if (burst_left > 0) burst_left--;
    end
  endtask

  // FILE LOADING
  task automatic load_sources(int p);
    int fd;
    string line;
    string kind;
    tb_frame frame = null;
    fd = $fopen($sformatf("%s/src%0d.txt", test_dir, p), "r");
    if (fd == 0) return;
    while ($fgets(line, fd)) begin
      if (line.len() < 2) continue;
      kind = line.substr(0, 0);
      if (kind == "F") begin
        int expect_out;
        frame = new();
        void'($sscanf(line, "F %d %d %d %d %d", frame.index, frame.phase, frame.token,
                      frame.stream, expect_out));
        frame.expect_out = expect_out[0];
      end else if (kind == "B") begin
        tb_beat beat = new();
        int last;
        void'($sscanf(line, "B %d %d %h %h %h", beat.gap, last, beat.user, beat.keep, beat.data));
        beat.last = last[0];
        frame.beats.push_back(beat);
      end else if (kind == "E") begin
        source_box[p].put(frame);
        frames_loaded[p]++;
      end
    end
    $fclose(fd);
  endtask

  task automatic load_expected(int s);
    int fd;
    string line;
    string kind;
    tb_expect exp = null;
    fd = $fopen($sformatf("%s/exp%0d.txt", test_dir, s), "r");
    if (fd == 0) return;
    while ($fgets(line, fd)) begin
      if (line.len() < 2) continue;
      kind = line.substr(0, 0);
      if (kind == "X") begin
        tb_expect_bits frame = new();
        frame.data = '0;
        frame.last_keep = '0;
        void'($sscanf(line, "X %d %d %h %d %h %h %d", frame.index, frame.phase, frame.status,
                      frame.beats, frame.last_keep, frame.data, frame.bits));
        exp = frame;
        expected[s].push_back(exp);
      end else if (kind == "H") begin
        tb_history hist = new();
        int clean;
        hist.data = '0;
        void'($sscanf(line, "H %d %d %d %h", hist.iteration, clean, hist.flips, hist.data));
        hist.clean = clean[0];
        exp.history.push_back(hist);
      end
    end
    $fclose(fd);
  endtask

  // SEQUENCER COMMANDS
  task automatic enter_reset();
    rst_n = 1'b0;
    phase++;
    current.delete();
    for (int s = 0; s < 2; s++) begin
      latency_queue[s].delete();
      while (expected[s].size() > 0 && expected[s][0].phase < phase) void'(expected[s].pop_front());
    end
  endtask

  // With during_write set, a write is started and reset is asserted in its access phase
  task automatic do_reset(int cycles, bit during_write, logic [15:0] addr, logic [31:0] data);
    if (during_write) begin
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = 1'b1;
      paddr   = addr;
      pwdata  = data;
      pstrb   = 4'hF;
      @(negedge clk);
      penable = 1'b1;

      // PREADY is sampled before the edge that would end the access
      #0.1;
      $display("FIGURE reset_met_write_with_pready_low %0d", !pready);
    end
    enter_reset();
    repeat (cycles) @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    rst_n   = 1'b1;
  endtask

  // The setup phase falls in the last reset cycle and the access phase in the first cycle after
  task automatic reset_access(int cycles, bit write, logic [15:0] addr, logic [31:0] data,
                              logic [31:0] mask);
    int waits = 0;
    enter_reset();
    repeat (cycles - 1) @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? 4'hF : 4'h0;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    forever begin
      @(negedge clk);
      if (apb_done_r || waits >= APB_TIMEOUT) break;
      waits++;
    end
    psel    = 1'b0;
    penable = 1'b0;
    if (waits > 0)
      fail($sformatf("APB access to %h in the first cycle after reset took %0d wait states", addr,
                     waits));
    else if (apb_err_r) fail($sformatf("APB access to %h after reset got PSLVERR", addr));
    else if (!write && (apb_rdata_r & mask) !== (data & mask))
      fail($sformatf("read %h in the first cycle after reset = %h, expected %h under mask %h",
                     addr, apb_rdata_r, data, mask));
  endtask

  task automatic end_check(longint limit);
    longint start = cycle;
    bit idle;
    forever begin
      idle = 1'b1;
      for (int p = 0; p < NUM_PORTS; p++) if (frames_done[p] < frames_loaded[p]) idle = 1'b0;
      for (int s = 0; s < 2; s++) if (expected[s].size() > 0) idle = 1'b0;
      if (idle) break;
      if (cycle - start > limit) begin
        for (int s = 0; s < 2; s++)
          if (expected[s].size() > 0)
            fail($sformatf("stream %0d: %0d frames never delivered (next is frame %0d)", s,
                           expected[s].size(), expected[s][0].index));
        for (int p = 0; p < NUM_PORTS; p++)
          if (frames_done[p] < frames_loaded[p])
            fail($sformatf("port %0d: source stuck after %0d of %0d frames", p, frames_done[p],
                           frames_loaded[p]));
        return;
      end
      @(negedge clk);
    end
    repeat (200) @(negedge clk);
    if (current.size() > 0) fail("partial egress frame at the end");
  endtask

  int level = 0;
  int step_stopped [NUM_PORTS];  // frames released before the held one, per port
  longint stall_mark [NUM_PORTS];
  int park_mask;
  int park_reads = 0;
  logic [7:0] parked_seen = '0;

  // BEATS OF THE FRAME IN PROGRESS, index NUM_PORTS for the encoder input
  int mid_beats [NUM_PORTS+1];

  initial for (int p = 0; p <= NUM_PORTS; p++) mid_beats[p] = 0;

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!rst_n) mid_beats[p] = 0;
      else if (in_valid[p] && in_ready[p]) mid_beats[p] = in_last[p] ? 0 : mid_beats[p] + 1;
    end
    if (!rst_n) mid_beats[NUM_PORTS] = 0;
    else if (enc_valid && enc_ready)
      mid_beats[NUM_PORTS] = enc_last ? 0 : mid_beats[NUM_PORTS] + 1;
  end

  // GOVERNOR AND DISPATCH MONITOR
  int     out_frames [2];  // egress frames per stream since reset of the bench
  int     out_cuts [2];
  longint out_iter_sum [2];
  int     out_iter_max_cut [2];
  int     mark_frames [2];
  int     mark_cuts [2];
  longint mark_iter_sum [2];
  int     port_frames [NUM_PORTS];  // TLASTs accepted per port
  int     enc_frames_in = 0;  // TLASTs accepted on the encoder input
  int     port_beats [NUM_PORTS];  // beats of the frame in progress
  int     mark_port_frames [NUM_PORTS];
  logic [7:0] busy_park = '0;

  initial begin
    for (int s = 0; s < 2; s++) begin
      out_frames[s] = 0;
      out_cuts[s] = 0;
      out_iter_sum[s] = 0;
      out_iter_max_cut[s] = 0;
      mark_frames[s] = 0;
      mark_cuts[s] = 0;
      mark_iter_sum[s] = 0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_frames[p] = 0;
      port_beats[p] = 0;
      mark_port_frames[p] = 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready && out_last) begin
      int s;
      s = int'(out_user[0]);
      out_frames[s]++;
      out_iter_sum[s] += longint'(out_user[20:17]);
      if (out_user[22]) begin
        out_cuts[s]++;
        if (int'(out_user[20:17]) > out_iter_max_cut[s]) out_iter_max_cut[s] = int'(out_user[20:17]);
      end
    end
    if (rst_n && enc_valid && enc_ready && enc_last) enc_frames_in++;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rst_n && in_valid[p] && in_ready[p]) begin
        if (in_last[p]) begin
          port_frames[p]++;
          port_beats[p] = 0;
        end else port_beats[p]++;
      end
    end
  end

  task automatic gov_mark();
    for (int s = 0; s < 2; s++) begin
      mark_frames[s] = out_frames[s];
      mark_cuts[s] = out_cuts[s];
      mark_iter_sum[s] = out_iter_sum[s];
    end
    for (int p = 0; p < NUM_PORTS; p++) mark_port_frames[p] = port_frames[p];
  endtask

  // Cuts of a stream since the mark, bounded in parts per 10,000 of its frames
  task automatic gov_cuts(int s, int min_cuts, int max_bp);
    int frames = out_frames[s] - mark_frames[s];
    int cuts = out_cuts[s] - mark_cuts[s];
    $display("FIGURE stream%0d_frames_since_mark %0d", s, frames);
    $display("FIGURE stream%0d_gov_cuts %0d (%0.2f%%)", s, cuts,
             frames > 0 ? 100.0 * cuts / frames : 0.0);
    if (frames > 0)
      $display("FIGURE stream%0d_mean_iterations %0.3f", s,
               real'(out_iter_sum[s] - mark_iter_sum[s]) / frames);
    if (frames == 0) fail($sformatf("stream %0d delivered no frame since the mark", s));
    if (cuts < min_cuts)
      fail($sformatf("stream %0d: %0d governor cuts, expected at least %0d", s, cuts, min_cuts));
    if (longint'(cuts) * 10000 > longint'(max_bp) * frames)
      fail($sformatf("stream %0d: %0d governor cuts in %0d frames, above %0d per 10,000", s, cuts,
                     frames, max_bp));
  endtask

  // Stream s delivered at least permille of the frames of both streams since the mark
  task automatic share_check(int s, int permille);
    int mine = out_frames[s] - mark_frames[s];
    int both = mine + out_frames[1-s] - mark_frames[1-s];
    $display("FIGURE stream%0d_share %0d of %0d frames", s, mine, both);
    if (both == 0 || longint'(mine) * 1000 < longint'(permille) * both)
      fail($sformatf("stream %0d delivered %0d of %0d frames, below %0d per mille", s, mine, both,
                     permille));
  endtask

  // Frames ended on the input of stream s, the encoder input for the TRX transmit stream
  function automatic int input_frames(int s);
    return (s < NUM_PORTS) ? port_frames[s] : enc_frames_in;
  endfunction

  // Commit requests timed so that each lands at the TLAST of frame f of its stream's input.
  // The streams in extra are requested by the first write, whatever their input is doing.
  task automatic commit_at(int mask, int f, longint limit, int extra);
    int pending = mask & 3;
    longint start = cycle;
    logic [31:0] rdata;
    logic err;
    while (pending != 0) begin
      for (int p = 0; p < 2; p++) begin
        if (!pending[p]) continue;
        if (input_frames(p) > f) begin
          fail($sformatf("stream %0d passed frame %0d before its commit", p, f));
          pending[p] = 1'b0;
        end else if (input_frames(p) == f) begin
          apb_transfer(1'b1, REG_COMMIT, 32'(1 << p | extra), 4'hF, rdata, err);
          extra = 0;
          if (err) fail($sformatf("commit of stream %0d before frame %0d got PSLVERR", p, f));
          if (input_frames(p) > f)
            fail($sformatf("commit of stream %0d ended after the TLAST of frame %0d", p, f));
          pending[p] = 1'b0;
        end
      end
      if (pending != 0) begin
        if (cycle - start > limit) begin
          fail($sformatf("ports %b never reached frame %0d", pending, f));
          break;
        end
        @(negedge clk);
      end
    end
  endtask

  task automatic run_script();
    int fd;
    string line;
    string cmd;
    int a, b, c, d;
    logic [31:0] rdata;
    logic err;
    fd = $fopen($sformatf("%s/script.txt", test_dir), "r");
    if (fd == 0) begin
      fail("no script");
      return;
    end
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line.substr(0, 0) == "#") continue;
      void'($sscanf(line, "%s", cmd));
      a = 0;
      b = 0;
      c = 0;
      d = 0;
      case (cmd)
        "W": begin
          c = 0;
          void'($sscanf(line, "W %h %h %d", a, b, c));
          apb_write(16'(a), 32'(b), 4'hF, c);
        end
        "WS": begin
          void'($sscanf(line, "WS %h %h %h %d", a, b, c, d));
          apb_write(16'(a), 32'(b), 4'(c), d);
        end
        "R": begin
          void'($sscanf(line, "R %h %h %h %d", a, b, c, d));
          apb_read(16'(a), rdata, err);
          if (err !== d[0])
            fail($sformatf("read %h: PSLVERR %0d, expected %0d", a, err, d));
          else if ((rdata & 32'(c)) !== (32'(b) & 32'(c)))
            fail($sformatf("read %h = %h, expected %h under mask %h", a, rdata, b, c));
        end
        "POLL": begin
          longint start = cycle;
          void'($sscanf(line, "POLL %h %h %h %d", a, b, c, d));
          forever begin
            apb_read(16'(a), rdata, err);
            if ((rdata & 32'(c)) == (32'(b) & 32'(c)) && !err) break;
            if (cycle - start > longint'(d)) begin
              fail($sformatf("poll %h: still %h, waiting for %h under mask %h", a, rdata, b, c));
              break;
            end
          end
        end
        "PRINT": begin
          string name;
          void'($sscanf(line, "PRINT %s %h", name, a));
          apb_read(16'(a), rdata, err);
          $display("FIGURE %s %0d (0x%h)", name, rdata, rdata);
        end
        "PEAK": begin
          // Prints a register field and fails when it is above a bound
          string name;
          void'($sscanf(line, "PEAK %s %h %d %d %d", name, a, b, c, d));
          apb_read(16'(a), rdata, err);
          $display("FIGURE %s %0d", name, (rdata >> b) & ((1 << c) - 1));
          if (((rdata >> b) & ((1 << c) - 1)) > d)
            fail($sformatf("%s is %0d, above %0d", name, (rdata >> b) & ((1 << c) - 1), d));
        end
        "CORES": begin
          logic [31:0] seen = '0;
          void'($sscanf(line, "CORES %d %d", a, b));
          for (int i = 0; i < a; i++) begin
            apb_read(REG_CORE_STS, rdata, err);
            seen |= rdata;
          end
          $display("FIGURE cores_seen_busy 0x%h", seen[23:16]);
          if (seen[16+:8] != 8'(b)) fail($sformatf("cores seen busy %h, expected %h", seen[23:16], b));
        end
        "STEP": begin
          // Releases one frame at a time until a first beat is held, then skips the rest
          int e;
          int stopped = -1;
          void'($sscanf(line, "STEP %d %d %d %d", a, b, c, d));
          for (int token = b; token <= c; token++) begin
            int done_before = frames_done[a];
            int held = 0;
            released[a] = token;
            while (frames_done[a] == done_before && held < STEP_HOLD) begin
              @(negedge clk);
              held = first_wait_r[a] ? held + 1 : 0;
            end
            if (held >= STEP_HOLD) begin
              stopped = token;
              break;
            end
          end
          if (stopped < 0) fail($sformatf("port %0d never held a first beat", a));
          else begin
            $display("FIGURE frames_before_held_beat %0d", stopped - b);
            step_stopped[a] = stopped - b;
            skip_low[a] = stopped + 1;
            skip_high[a] = c;
            e = 0;
            while (e < expected[a].size()) begin
              if (expected[a][e].index > d + stopped - b && expected[a][e].index <= d + c - b)
                expected[a].delete(e);
              else e++;
            end
          end
        end
        "LEVEL": begin
          void'($sscanf(line, "LEVEL %h %d %d %d", a, b, c, d));
          level = 0;
          for (int i = 0; i < d; i++) begin
            apb_read(16'(a), rdata, err);
            if (int'((rdata >> b) & ((1 << c) - 1)) > level) level = int'((rdata >> b) & ((1 << c) - 1));
          end
          $display("FIGURE level_before %0d", level);
        end
        "POLLLE": begin
          longint start = cycle;
          void'($sscanf(line, "POLLLE %h %d %d %d", a, b, c, d));
          forever begin
            apb_read(16'(a), rdata, err);
            if (int'((rdata >> b) & ((1 << c) - 1)) <= level) break;
            if (cycle - start > longint'(d)) begin
              fail($sformatf("register %h field %0d never fell to %0d", a, (rdata >> b) & ((1 << c) - 1),
                             level));
              break;
            end
          end
          $display("FIGURE level_recovered_after %0d", cycle - start);
        end
        "MARK": begin
          void'($sscanf(line, "MARK %d", a));
          stall_mark[a] = stall_count[a];
        end
        "STALLS": begin
          void'($sscanf(line, "STALLS %d %d", a, b));
          $display("FIGURE port%0d_stalls_since_mark %0d", a, stall_count[a] - stall_mark[a]);
          if (stall_count[a] - stall_mark[a] > b)
            fail($sformatf("port %0d TREADY low with TVALID high for %0d cycles since the mark", a,
                           stall_count[a] - stall_mark[a]));
        end
        "GO": begin
          void'($sscanf(line, "GO %d %d", a, b));
          released[a] = b;
        end
        "WAIT_SRC": begin
          longint start = cycle;
          void'($sscanf(line, "WAIT_SRC %d %d %d", a, b, c));
          while (frames_done[a] < b && cycle - start < longint'(c)) @(negedge clk);
          if (frames_done[a] < b) fail($sformatf("port %0d sent %0d frames, waited for %0d", a,
                                                 frames_done[a], b));
        end
        "WAIT_OUT": begin
          longint start = cycle;
          void'($sscanf(line, "WAIT_OUT %d %d %d", a, b, c));
          while (checked[a] < b && cycle - start < longint'(c)) @(negedge clk);
          if (checked[a] < b) fail($sformatf("stream %0d delivered %0d frames, waited for %0d", a,
                                             checked[a], b));
        end
        "WAIT_IDX": begin
          // Every frame of the stream with a lower index has been checked or dropped by a reset
          longint start = cycle;
          void'($sscanf(line, "WAIT_IDX %d %d %d", a, b, c));
          while (expected[a].size() > 0 && expected[a][0].index < b && cycle - start < longint'(c))
            @(negedge clk);
          if (expected[a].size() > 0 && expected[a][0].index < b)
            fail($sformatf("stream %0d frame %0d not delivered", a, expected[a][0].index));
        end
        "WAIT_STALL": begin
          longint start = cycle;
          void'($sscanf(line, "WAIT_STALL %d %d", a, b));
          while (!first_wait_r[a] && cycle - start < longint'(b)) @(negedge clk);
          if (!first_wait_r[a]) fail($sformatf("port %0d never held a first beat", a));
        end
        "IDLE": begin
          void'($sscanf(line, "IDLE %d", a));
          repeat (a) @(negedge clk);
        end
        "BP": begin
          void'($sscanf(line, "BP %d %d %d", a, b, c));
          sink_prob = a;
          burst_period = b;
          burst_len = c;
        end
        "HOLD": begin
          void'($sscanf(line, "HOLD %d", a));
          sink_hold = a[0];
        end
        "RST": begin
          void'($sscanf(line, "RST %d", a));
          do_reset(a, 1'b0, 16'h0, 32'h0);
        end
        "RSTW": begin
          void'($sscanf(line, "RSTW %d %h %h", a, b, c));
          do_reset(a, 1'b1, 16'(b), 32'(c));
        end
        "RSTA": begin
          int mask;
          void'($sscanf(line, "RSTA %d %d %h %h %h", a, b, c, d, mask));
          reset_access(a, b[0], 16'(c), 32'(d), 32'(mask));
        end
        "ORDER_MARK": egress_order.delete();
        "ALT": begin
          // The first a frames since the mark alternate between the streams
          string order = "";
          void'($sscanf(line, "ALT %d", a));
          foreach (egress_order[i]) if (i < 64) order = {order, egress_order[i] ? "1" : "0"};
          $display("FIGURE egress_streams %s", order);
          if (egress_order.size() < a)
            fail($sformatf("%0d frames delivered since the mark, expected at least %0d",
                           egress_order.size(), a));
          for (int i = 1; i < a && i < egress_order.size(); i++)
            if (egress_order[i] == egress_order[i-1]) begin
              fail($sformatf("frames %0d and %0d since the mark both came from stream %0d", i - 1,
                             i, egress_order[i]));
              break;
            end
        end
        "PARKCHK": begin
          // No core is parked without its park bit, and none is parked while it holds a frame
          void'($sscanf(line, "PARKCHK %d %h", a, park_mask));
          for (int i = 0; i < a; i++) begin
            apb_read(REG_CORE_STS, rdata, err);
            park_reads++;
            parked_seen |= rdata[7:0];
            if (|(rdata[7:0] & ~8'(park_mask)))
              fail($sformatf("CORE_STS %h shows a core parked outside CORE_PARK %h", rdata,
                             park_mask));
            if (|(rdata[7:0] & rdata[23:16]))
              fail($sformatf("CORE_STS %h shows a core both parked and busy", rdata));
            if (|(rdata[7:0] & ~CORE_MASK) || |(rdata[23:16] & ~CORE_MASK))
              fail($sformatf("CORE_STS %h has a bit above core %0d", rdata, NUM_CORES - 1));
          end
        end
        "PARKSUM": begin
          $display("FIGURE core_sts_reads %0d", park_reads);
          $display("FIGURE cores_seen_parked 0x%h", parked_seen);
        end
        "FIRST": begin
          void'($sscanf(line, "FIRST %d", a));
          if (!first_valid[a]) fail($sformatf("port %0d had no beat in the first cycle after reset", a));
          else if (!first_fire[a])
            fail($sformatf("port %0d did not accept a beat in the first cycle after reset", a));
        end
        "IRQ": begin
          void'($sscanf(line, "IRQ %d", a));
          if (irq !== a[0]) fail($sformatf("o_irq is %b, expected %0d", irq, a));
        end
        "TPUT": begin
          longint window;
          void'($sscanf(line, "TPUT %d %d", a, b));
          window = last_tlast[a] - first_tlast[a];
          $display("FIGURE port%0d_frames %0d", a, tlast_count[a]);
          $display("FIGURE port%0d_cycles_first_to_last_tlast %0d", a, window);
          $display("FIGURE port%0d_tready_low_after_first_frame %0d", a, low_at_last[a]);
          $display("FIGURE port%0d_stall_cycles %0d", a, stall_count[a]);
          if (low_at_last[a] > b)
            fail($sformatf("port %0d TREADY low for %0d cycles after the first frame", a,
                           low_at_last[a]));
        end
        "LAT": begin
          void'($sscanf(line, "LAT %d %d", a, b));
          if (latency_count[a] > 0)
            $display("FIGURE stream%0d_latency_max %0d mean %0.1f over %0d frames", a,
                     latency_max[a], real'(latency_sum[a]) / latency_count[a], latency_count[a]);
          if (latency_count[a] == 0) fail($sformatf("no latency measured on stream %0d", a));
          else if (latency_max[a] > b)
            fail($sformatf("stream %0d latency %0d above %0d", a, latency_max[a], b));
        end
        "END": begin
          void'($sscanf(line, "END %d", a));
          end_check(longint'(a));
        end
        "TIMEOUT": begin
          void'($sscanf(line, "TIMEOUT %d", a));
          timeout_cycles = a;
        end
        "GOV": begin
          void'($sscanf(line, "GOV %d", a));
          gov_present = a[0];
        end
        // GOVERNOR AND DISPATCH COMMANDS
        "GMARK": gov_mark();
        "GCUT": begin
          void'($sscanf(line, "GCUT %d %d %d", a, b, c));
          gov_cuts(a, b, c);
        end
        "OUTSINCE": begin
          // Stream 2 stands for both streams together
          int since;
          void'($sscanf(line, "OUTSINCE %d %d %d", a, b, c));
          since = 0;
          for (int s = 0; s < 2; s++) if (a == s || a == 2) since += out_frames[s] - mark_frames[s];
          $display("FIGURE stream%0d_out_since_mark %0d", a, since);
          if (since < b || since > c)
            fail($sformatf("stream %0d delivered %0d frames since the mark, expected %0d to %0d",
                           a, since, b, c));
        end
        "INSINCE": begin
          if ($sscanf(line, "INSINCE %d %d %d", a, b, c) < 3) c = 1 << 30;
          $display("FIGURE port%0d_in_since_mark %0d", a, port_frames[a] - mark_port_frames[a]);
          if (port_frames[a] - mark_port_frames[a] < b || port_frames[a] - mark_port_frames[a] > c)
            fail($sformatf("port %0d took %0d frames since the mark, expected %0d to %0d", a,
                           port_frames[a] - mark_port_frames[a], b, c));
        end
        "FIG": $display("FIGURE %s", line.substr(4, line.len() - 2));
        "LBUFSUM": begin
          // Slots held by both streams together
          void'($sscanf(line, "LBUFSUM %d", a));
          apb_read(REG_LBUF_OCC, rdata, err);
          $display("FIGURE lbuf_slots_held %0d", rdata[4:0] + rdata[12:8]);
          if (int'(rdata[4:0]) + int'(rdata[12:8]) != a)
            fail($sformatf("LBUF_OCC %h holds %0d slots, expected %0d", rdata,
                           rdata[4:0] + rdata[12:8], a));
        end
        "PARKBUSY": begin
          // Parks exactly the cores that CORE_STS shows busy, which must be one
          apb_read(REG_CORE_STS, rdata, err);
          busy_park = rdata[23:16];
          $display("FIGURE parked_busy_core 0x%h", busy_park);
          if ($countones(busy_park) != 1)
            fail($sformatf("CORE_STS %h shows %0d busy cores, expected one", rdata,
                           $countones(busy_park)));
          apb_write(REG_CORE_PARK, 32'(busy_park), 4'hF, 0);
        end
        "PARKDONE": begin
          longint start = cycle;
          void'($sscanf(line, "PARKDONE %d", a));
          forever begin
            apb_read(REG_CORE_STS, rdata, err);
            if (rdata[7:0] == busy_park) break;
            if (cycle - start > longint'(a)) begin
              fail($sformatf("CORE_STS %h never showed cores %h parked", rdata, busy_park));
              break;
            end
          end
          $display("FIGURE parked_core_drained_after %0d", cycle - start);
        end
        "SHARE": begin
          void'($sscanf(line, "SHARE %d %d", a, b));
          share_check(a, b);
        end
        "COMMIT_AT": begin
          void'($sscanf(line, "COMMIT_AT %d %d %d %d", a, b, c, d));
          commit_at(a, b, longint'(c), d);
        end
        "WAIT_LAST": begin
          // The input of stream a has accepted the TLAST of its frame b
          longint start = cycle;
          void'($sscanf(line, "WAIT_LAST %d %d %d", a, b, c));
          while (input_frames(a) <= b && cycle - start < longint'(c)) @(negedge clk);
          if (input_frames(a) <= b) fail($sformatf("stream %0d input never ended frame %0d", a, b));
        end
        "GOVSAMPLE": begin
          // GOV_STS read a times, c cycles apart. The streams in mask b must each read a
          // limit below 8 at least once, and those in mask d must read 8 every time.
          int lowest [2] = '{8, 8};
          void'($sscanf(line, "GOVSAMPLE %d %d %d %d", a, b, c, d));
          for (int i = 0; i < a; i++) begin
            apb_read(REG_GOV_STS, rdata, err);
            for (int s = 0; s < 2; s++) begin
              int limit = int'(rdata[8*s+:4]);
              if (limit < lowest[s]) lowest[s] = limit;
              if (d[s] && limit != 8)
                fail($sformatf("GOV_STS %h: stream %0d limit %0d, expected 8", rdata, s, limit));
            end
            repeat (c) @(negedge clk);
          end
          for (int s = 0; s < 2; s++) begin
            $display("FIGURE stream%0d_lowest_limit %0d over %0d reads", s, lowest[s], a);
            if (b[s] && lowest[s] >= 8)
              fail($sformatf("stream %0d never read a limit below 8 in GOV_STS", s));
          end
        end
        // SINK PATTERNS AND MID-FRAME WAITS
        "BPPAT": begin
          // Egress ready follows bit (cycle mod a) of mask b, and a of 0 returns to BP
          logic [63:0] mask = '0;
          void'($sscanf(line, "BPPAT %d %h", a, mask));
          sink_pat_len = a;
          sink_pat = mask;
        end
        "WAIT_BEATS": begin
          // Port a (NUM_PORTS for the encoder input) has taken exactly b beats of its frame
          longint start = cycle;
          void'($sscanf(line, "WAIT_BEATS %d %d %d", a, b, c));
          while (mid_beats[a] != b && cycle - start < longint'(c)) @(negedge clk);
          if (mid_beats[a] != b) fail($sformatf("port %0d never held %0d beats of a frame", a, b));
        end
        "WAIT_OUTMID": begin
          longint start = cycle;
          void'($sscanf(line, "WAIT_OUTMID %d", a));
          while (current.size() == 0 && cycle - start < longint'(a)) @(negedge clk);
          if (current.size() == 0) fail("no egress frame was ever part delivered");
        end
        "NOTE": $display("%s", line.substr(0, line.len() - 2));
        default: begin
          bit known;
          codec_command(cmd, line, known);
          if (!known) fail($sformatf("unknown command: %s", line));
        end
      endcase
    end
    $fclose(fd);
  endtask

  // ENCODER SOURCE
  mailbox #(tb_frame) enc_box = new();
  int enc_released = 0;
  int enc_done = 0;
  int enc_loaded = 0;
  logic enc_fire_r = 1'b0;
  logic enc_first_fire = 1'b0;
  logic enc_first_valid = 1'b0;
  bit enc_first_beat = 1'b0;
  logic enc_first_wait_r = 1'b0;
  int enc_skip_low = -1;
  int enc_skip_high = -2;

  function automatic bit enc_skipped(tb_frame frame);
    return frame.token >= enc_skip_low && frame.token <= enc_skip_high;
  endfunction

  task automatic enc_idle();
    enc_valid = 1'b0;
    enc_last = 1'b0;
    enc_first_beat = 1'b0;
  endtask

  task automatic enc_run();
    tb_frame frame;
    bit held;
    forever begin
      if (enc_box.num() == 0) enc_idle();
      enc_box.get(frame);
      while ((frame.phase > phase || enc_released < frame.token) && !enc_skipped(
          frame
      )) begin
        enc_idle();
        @(negedge clk);
      end
      if (frame.phase < phase || enc_skipped(frame)) begin
        enc_done++;
        continue;
      end
      for (int b = 0; b < frame.beats.size(); b++) begin
        tb_beat beat = frame.beats[b];
        repeat (beat.gap) begin
          enc_idle();
          @(negedge clk);
        end
        if (frame.phase != phase) break;
        held = gated(NUM_PORTS, frame, b);
        if (held) begin
          enc_idle();
          gate_hold(NUM_PORTS);
        end
        offered_last[NUM_PORTS] = (b == frame.beats.size() - 1);
        enc_valid = 1'b1;
        enc_data = beat.data[ENC_W-1:0];
        enc_keep = beat.keep[ENC_W/8-1:0];
        enc_last = beat.last;
        enc_user = beat.user[4:0];
        enc_first_beat = (b == 0);
        do @(negedge clk); while (!enc_fire_r && frame.phase == phase);
        if (frame.phase != phase) break;
        if (held) begin
          gate_accept[NUM_PORTS] = cycle;
          gate_end_bp[NUM_PORTS] = (end_at[NUM_PORTS] == cycle) ? end_bp[NUM_PORTS] : -1;
        end
      end
      enc_done++;
    end
  endtask

  task automatic load_encoder();
    int fd;
    string line;
    string kind;
    tb_frame frame = null;
    fd = $fopen($sformatf("%s/enc.txt", test_dir), "r");
    if (fd == 0) return;
    while ($fgets(
        line, fd
    )) begin
      if (line.len() < 2) continue;
      kind = line.substr(0, 0);
      if (kind == "F") begin
        int expect_out;
        frame = new();
        void'($sscanf(
            line,
            "F %d %d %d %d %d",
            frame.index,
            frame.phase,
            frame.token,
            frame.stream,
            expect_out
        ));
        frame.expect_out = expect_out[0];
      end else if (kind == "B") begin
        tb_beat beat = new();
        int last;
        void'($sscanf(line, "B %d %d %h %h %h", beat.gap, last, beat.user, beat.keep, beat.data));
        beat.last = last[0];
        frame.beats.push_back(beat);
      end else if (kind == "E") begin
        enc_box.put(frame);
        enc_loaded++;
      end
    end
    $fclose(fd);
  endtask

  // CODED OUTPUT SINK AND SCOREBOARD
  tb_cw_expect cw_expected          [$];
  int          cw_checked = 0;
  int          cw_beat_index = 0;
  bit          cw_unexpected = 1'b0;
  int          cw_prob = 100;
  bit          cw_hold = 1'b0;
  longint      cw_release_cycle = -1;  // the hold ends at the negedge of this cycle
  int          cw_pat_len = 0;  // a fixed ready pattern of this many cycles replaces cw_prob
  logic [63:0] cw_pat = '0;
  tb_rng       cw_rng;

  task automatic load_coded();
    int fd;
    string line;
    fd = $fopen($sformatf("%s/cw.txt", test_dir), "r");
    if (fd == 0) return;
    while ($fgets(
        line, fd
    )) begin
      tb_cw_expect exp;
      if (line.len() < 2 || line.substr(0, 0) != "C") continue;
      exp = new();
      exp.data = '0;
      void'($sscanf(line, "C %d %d %h %d %h", exp.index, exp.phase, exp.user, exp.bits, exp.data));
      cw_expected.push_back(exp);
    end
    $fclose(fd);
  endtask

  task automatic cw_sink_run();
    forever begin
      @(negedge clk);
      if (cycle == cw_release_cycle) cw_hold = 1'b0;
      if (cw_pat_len > 0) cw_ready = !cw_hold && cw_pat[cycle%cw_pat_len];
      else cw_ready = !cw_hold && (cw_rng.range(0, 99) < cw_prob);
    end
  endtask

  function automatic void drop_old_coded();
    while (cw_expected.size() > 0 && cw_expected[0].phase < phase) void'(cw_expected.pop_front());
  endfunction

  function automatic void cw_beat();
    tb_cw_expect              exp;
    int                       beats;
    int                       index;
    int                       wrong = 0;
    logic        [CW_W/8-1:0] want_keep;
    logic        [  CW_W-1:0] want_data;

    if (cw_beat_index == 0) begin
      drop_old_coded();
      cw_unexpected = (cw_expected.size() == 0);
      if (cw_unexpected) fail($sformatf("unexpected coded frame, TUSER %h", cw_user));
    end
    if (cw_unexpected) begin
      cw_beat_index = cw_last ? 0 : cw_beat_index + 1;
      return;
    end

    exp   = cw_expected[0];
    index = cw_beat_index;
    beats = (exp.bits + CW_W - 1) / CW_W;
    for (int i = 0; i < CW_W / 8; i++)
    want_keep[i] = (index < beats - 1 || 8 * i < exp.bits - CW_W * index);
    want_data = exp.data[index*CW_W+:CW_W];
    if (index >= beats)
      fail($sformatf("coded frame %0d: beat %0d of %0d", exp.index, index + 1, beats));
    else begin
      if (cw_keep !== want_keep)
        fail($sformatf(
             "coded frame %0d beat %0d: TKEEP %h, expected %h", exp.index, index, cw_keep, want_keep
             ));
      for (int i = 0; i < CW_W; i++) if (want_keep[i/8] && cw_data[i] !== want_data[i]) wrong++;
      if (wrong > 0)
        fail($sformatf("coded frame %0d beat %0d: %0d bits differ", exp.index, index, wrong));
    end
    if (cw_user !== exp.user)
      fail($sformatf(
           "coded frame %0d beat %0d: TUSER %h, expected %h", exp.index, index, cw_user, exp.user));
    if (cw_last != (index == beats - 1))
      fail($sformatf(
           "coded frame %0d: TLAST %0d on beat %0d of %0d", exp.index, cw_last, index, beats));
    cw_beat_index++;
    if (cw_last) begin
      void'(cw_expected.pop_front());
      cw_checked++;
      cw_beat_index = 0;
    end
  endfunction

  // ENCODER MONITOR
  logic                cw_stall_r = 1'b0;
  logic   [  CW_W-1:0] cw_data_r;
  logic   [CW_W/8-1:0] cw_keep_r;
  logic                cw_last_r;
  logic   [       5:0] cw_user_r;
  longint              enc_stalls = 0;
  int                  enc_tlasts = 0;
  longint              cw_first = -1;
  longint              cw_last_cycle = -1;
  longint              cw_beats = 0;

  always @(posedge clk) begin
    enc_fire_r <= rst_n && enc_valid && enc_ready;
    enc_first_wait_r <= rst_n && enc_valid && !enc_ready && enc_first_beat;
    if (rst_n && rst_low_r) begin
      enc_first_fire  <= enc_valid && enc_ready;
      enc_first_valid <= enc_valid;
    end
    if (rst_n && enc_valid && !enc_ready && enc_tlasts > 0) enc_stalls++;
    if (rst_n && enc_valid && enc_ready && enc_last) enc_tlasts++;

    if (!rst_n) cw_beat_index = 0;
    else if (cw_valid && cw_ready) begin
      cw_beat();
      if (cw_first < 0) cw_first = cycle;
      cw_last_cycle = cycle;
      cw_beats++;
    end

    if (rst_n && cw_stall_r) begin
      if (!cw_valid || cw_data !== cw_data_r || cw_keep !== cw_keep_r || cw_last !== cw_last_r ||
          cw_user !== cw_user_r)
        fail("coded output changed while TREADY was low");
    end
    cw_stall_r <= rst_n && cw_valid && !cw_ready;
    cw_data_r  <= cw_data;
    cw_keep_r  <= cw_keep;
    cw_last_r  <= cw_last;
    cw_user_r  <= cw_user;
  end

  // STATISTICS MONITOR
  longint stat_live[2][16][COUNTERS_PER_ENTRY];  // current interval
  longint stat_snap[2][16][COUNTERS_PER_ENTRY];  // last completed interval
  longint stat_run[2][16][COUNTERS_PER_ENTRY];  // every event since reset
  int bp_pending[NUM_PORTS];
  int bp_entry[NUM_PORTS];
  bit bp_in_frame[NUM_PORTS];
  int enc_bp_pending;
  int enc_bp_entry;
  bit enc_bp_in_frame;
  int win_log2[2];
  longint win_sum[2];
  int win_count[2];
  logic [31:0] win_value[2];
  logic [31:0] win_settled[2];  // every read from now on shows at least this window
  logic [31:0] win_recent[2][$];  // windows completed within the latency
  longint win_recent_at[2][$];
  int win_latency = 0;
  longint stat_cycle = 0;
  longint snap_cycle = -1;
  longint delivery_cycle = -1;
  longint window_cycle = -1;
  longint win_read_cycle = -1;
  longint irq_write_cycle = -1;
  longint snap_after_delivery = -1;
  int snapshots = 0;
  int snapshots_unread = 0;
  bit snap_read = 1'b1;
  int win_reads = 0;
  int model_checks = 0;
  longint unpark_delay[NUM_PORTS];  // CORE_PARK clear to the acceptance of a waiting first beat

  function automatic void stat_clear();
    for (int s = 0; s < 2; s++) begin
      for (int e = 0; e < 16; e++) begin
        for (int k = 0; k < COUNTERS_PER_ENTRY; k++) begin
          stat_live[s][e][k] = 0;
          stat_snap[s][e][k] = 0;
          stat_run[s][e][k]  = 0;
        end
      end
      win_log2[s] = 6;
      win_sum[s] = 0;
      win_count[s] = 0;
      win_value[s] = '0;
      win_settled[s] = '0;
      win_recent[s].delete();
      win_recent_at[s].delete();
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      bp_pending[p] = 0;
      bp_entry[p] = 0;
      bp_in_frame[p] = 1'b0;
    end
    enc_bp_pending = 0;
    enc_bp_entry = 0;
    enc_bp_in_frame = 1'b0;
    snap_read = 1'b1;
    for (int p = 0; p <= NUM_PORTS; p++) begin
      end_at[p] = -1;
      end_bp[p] = 0;
      first_at[p] = -1;
      first_bp[p] = 0;
    end
  endfunction

  initial stat_clear();

  function automatic int port_stream(int p);
    return (NUM_PORTS > 1) ? p : 0;
  endfunction

  function automatic void stat_add(int s, int e, int k, longint value);
    stat_live[s][e][k] += value;
    stat_run[s][e][k] += value;
  endfunction

  function automatic void count_delivered(logic [STATUS_W-1:0] status);
    int s = int'(status[0]);
    int e = int'(status[4:1]);
    int iterations = int'(status[20:17]);
    stat_add(s, e, STAT_FRAMES, 1);
    stat_add(s, e, STAT_PARITY_FAIL, longint'(!status[21]));
    stat_add(s, e, STAT_CORRECTED, longint'(status[16:5]));
    stat_add(s, e, STAT_GOV_CUT, longint'(status[22]));
    if (iterations < 1 || iterations > MAX_ITER)
      fail($sformatf("delivered frame with %0d iterations", iterations));
    else stat_add(s, e, STAT_ITER_BASE + iterations - 1, 1);

    // HARQ counters, and combined frames stay out of the window
    if (HARQ && s == HARQ_STREAM) begin
      stat_add(s, e, STAT_COMBINED, longint'(status[28]));
      stat_add(s, e, STAT_COMBINED_FAIL, longint'(status[28] && !status[21]));
      stat_add(s, e, STAT_MISS, longint'(status[29]));
      if (status[28]) return;
    end

    win_sum[s] += iterations;
    win_count[s]++;
    if (win_count[s] == (1 << win_log2[s])) begin
      win_value[s][11:0] = 12'((win_sum[s] * 256) >> win_log2[s]);
      win_value[s][31:16] = win_value[s][31:16] + 16'd1;
      win_sum[s] = 0;
      win_count[s] = 0;
      win_recent[s].push_back(win_value[s]);
      win_recent_at[s].push_back(stat_cycle);
      window_cycle = stat_cycle;
    end
  endfunction

  // A read may show a window once its last frame is delivered, and must show it win_latency
  // cycles later. A read in the cycle of that delivery shows the window before.
  function automatic void check_win_read(int w);
    bit ok = (prdata === win_settled[w]);
    for (int i = 0; i < win_recent[w].size(); i++) if (prdata === win_recent[w][i]) ok = 1'b1;
    win_reads++;
    win_read_cycle = stat_cycle;
    if (!ok)
      fail($sformatf(
           "WIN_MEAN%0d read %h, testbench has %h and %0d windows pending",
           w,
           prdata,
           win_settled[w],
           win_recent[w].size()
           ));
  endfunction

  always @(posedge clk) begin
    logic access;
    int   s;
    stat_cycle++;
    access = psel && penable && pready && !pslverr;
    if (!rst_n) stat_clear();
    else begin
      // WIN_MEAN reads
      for (int w = 0; w < 2; w++) begin
        while (win_recent_at[w].size() > 0 &&
               win_recent_at[w][0] + longint'(win_latency) <= stat_cycle) begin
          win_settled[w] = win_recent[w].pop_front();
          void'(win_recent_at[w].pop_front());
        end
        if (access && !pwrite && paddr == (w == 0 ? REG_WIN_MEAN0 : REG_WIN_MEAN1))
          check_win_read(w);
      end
      if (access && pwrite && paddr == REG_IRQ_STATUS) irq_write_cycle = stat_cycle;

      // Abort closes the frame in progress before the stall of its own cycle is counted
      for (int p = 0; p < NUM_PORTS; p++) begin
        s = port_stream(p);
        if (access && pwrite && paddr == REG_ING_ABORT && pwdata[s] && bp_in_frame[p]) begin
          stat_add(s, bp_entry[p], STAT_BACKPRESSURE, bp_pending[p]);
          end_at[p] = stat_cycle;
          end_bp[p] = bp_pending[p];
          bp_pending[p]  = 0;
          bp_in_frame[p] = 1'b0;
        end
        if (in_valid[p] && !in_ready[p]) bp_pending[p]++;
        if (in_valid[p] && in_ready[p]) begin
          if (!bp_in_frame[p]) begin
            bp_entry[p] = int'(in_user[p][3:0]);
            first_at[p] = stat_cycle;
            first_bp[p] = bp_pending[p];
          end
          bp_in_frame[p] = 1'b1;
          if (in_last[p]) begin
            stat_add(s, bp_entry[p], STAT_BACKPRESSURE, bp_pending[p]);
            end_at[p] = stat_cycle;
            end_bp[p] = bp_pending[p];
            bp_pending[p]  = 0;
            bp_in_frame[p] = 1'b0;
          end
        end
      end

      // Encoder input of the transmit stream, counted against stream 1 whatever its TUSER
      if (NUM_PORTS == 1) begin
        if (access && pwrite && paddr == REG_ING_ABORT && pwdata[1] && enc_bp_in_frame) begin
          stat_add(1, enc_bp_entry, STAT_BACKPRESSURE, enc_bp_pending);
          end_at[NUM_PORTS] = stat_cycle;
          end_bp[NUM_PORTS] = enc_bp_pending;
          enc_bp_pending  = 0;
          enc_bp_in_frame = 1'b0;
        end
        if (enc_valid && !enc_ready) enc_bp_pending++;
        if (enc_valid && enc_ready) begin
          if (!enc_bp_in_frame) begin
            enc_bp_entry = int'(enc_user[3:0]);
            first_at[NUM_PORTS] = stat_cycle;
            first_bp[NUM_PORTS] = enc_bp_pending;
          end
          enc_bp_in_frame = 1'b1;
          if (enc_last) begin
            stat_add(1, enc_bp_entry, STAT_BACKPRESSURE, enc_bp_pending);
            end_at[NUM_PORTS] = stat_cycle;
            end_bp[NUM_PORTS] = enc_bp_pending;
            enc_bp_pending  = 0;
            enc_bp_in_frame = 1'b0;
          end
        end
      end

      if (out_valid && out_ready && out_last) begin
        count_delivered(STATUS_W'(out_user));
        delivery_cycle = stat_cycle;
      end
      if (cw_valid && cw_ready && cw_last && cw_user[4])
        stat_add(1, int'(cw_user[3:0]), STAT_FRAMES, 1);

      if (access && pwrite && paddr == REG_WIN_CFG) begin
        win_log2[0] = int'(pwdata[3:0]);
        win_log2[1] = int'(pwdata[11:8]);
        for (int w = 0; w < 2; w++) begin
          win_sum[w]   = 0;
          win_count[w] = 0;
        end
      end

      // The snapshot ends the interval after the events of its own cycle and restarts the counts
      if (access && pwrite && paddr == REG_STAT_SNAP && pwdata[0]) begin
        if (!snap_read) snapshots_unread++;
        stat_snap = stat_live;
        for (int i = 0; i < 2; i++)
        for (int e = 0; e < 16; e++)
        for (int k = 0; k < COUNTERS_PER_ENTRY; k++) stat_live[i][e][k] = 0;
        snapshots++;
        snap_read = 1'b0;
        snap_cycle = stat_cycle;
        snap_after_delivery = (delivery_cycle < 0) ? -1 : stat_cycle - delivery_cycle;
      end
    end
  end

  // STATISTICS COMMANDS
  function automatic logic [15:0] stat_addr(int s, int e, int k);
    return REG_STAT_BASE + 16'(1024 * s + 64 * e + 4 * k);
  endfunction

  task automatic stat_check(int s, int e, inout int nonzero);
    logic   [31:0] rdata;
    logic   [31:0] want;
    logic          err;
    longint        bin_sum = 0;
    int            counters = (HARQ && s == HARQ_STREAM) ? COUNTERS_PER_ENTRY : STAT_COUNTERS;
    for (int k = 0; k < counters; k++) begin
      want = 32'(stat_snap[s][e][k]);
      if (k >= STAT_ITER_BASE && k < STAT_COUNTERS) bin_sum += stat_snap[s][e][k];
      apb_read(stat_addr(s, e, k), rdata, err);
      if (want != 0) nonzero++;
      if (err) fail($sformatf("STAT stream %0d entry %0d counter %0d: PSLVERR", s, e, k));
      else if (rdata !== want)
        fail($sformatf(
             "STAT stream %0d entry %0d counter %0d = %0d, testbench has %0d", s, e, k, rdata, want
             ));
    end

    // Stream 1 of TRX has no egress, so it counts encoded frames only
    if ((NUM_PORTS > 1 || s == 0) && bin_sum != stat_snap[s][e][STAT_FRAMES])
      fail($sformatf(
           "stream %0d entry %0d: iteration bins sum to %0d, FRAMES %0d",
           s,
           e,
           bin_sum,
           stat_snap[s][e][STAT_FRAMES]
           ));
  endtask

  // Counter k of every set against the completed interval
  task automatic stat_counter_check(int k);
    logic [31:0] rdata;
    logic        err;
    for (int s = 0; s < 2; s++) begin
      for (int e = 0; e < 16; e++) begin
        apb_read(stat_addr(s, e, k), rdata, err);
        if (err) fail($sformatf("STAT stream %0d entry %0d counter %0d: PSLVERR", s, e, k));
        else if (rdata !== 32'(stat_snap[s][e][k]))
          fail($sformatf(
               "STAT stream %0d entry %0d counter %0d = %0d, testbench has %0d",
               s,
               e,
               k,
               rdata,
               stat_snap[s][e][k]
               ));
      end
    end
  endtask

  function automatic longint stat_total(int k);
    longint sum = 0;
    for (int s = 0; s < 2; s++) for (int e = 0; e < 16; e++) sum += stat_snap[s][e][k];
    return sum;
  endfunction

  // Counter k since reset, over stream s or over both streams when s is negative
  function automatic longint stat_run_total(int k, int s);
    longint sum = 0;
    for (int i = 0; i < 2; i++)
    if (s < 0 || s == i) for (int e = 0; e < 16; e++) sum += stat_run[i][e][k];
    return sum;
  endfunction

  // SYNCHRONIZED STATISTICS EVENTS
  // Waits for the held last beat of a stream s frame and lets the sink take it four edges on,
  // so an access can still be placed up to two cycles before the delivery. Returns the cycle
  // value the script sees at the negedge after that acceptance.
  task automatic release_held(int s, longint limit, output longint accept, output bit ok);
    longint start = cycle;
    ok = 1'b0;
    accept = -1;
    while (!(out_valid && out_last && !out_ready && int'(out_user[0]) == s)) begin
      if (cycle - start > limit) begin
        fail($sformatf("no held last beat of stream %0d at the egress", s));
        return;
      end
      @(negedge clk);
    end
    sink_force_cycle = cycle + 3;
    accept = cycle + 4;
    ok = 1'b1;
  endtask

  // An APB access whose PREADY edge is at script cycle target, with no wait state
  task automatic apb_at(longint target, bit write, logic [15:0] addr, logic [31:0] data,
                        output logic [31:0] rdata, output logic err, output bit placed);
    placed = (target - 2 >= cycle);
    if (!placed) begin
      fail($sformatf("access to %h cannot start in time for cycle %0d", addr, target));
      return;
    end
    while (cycle < target - 2) @(negedge clk);
    apb_transfer(write, addr, data, 4'hF, rdata, err);
    placed = (cycle == target);
  endtask

  // STAT_SNAP in the cycle the last beat of a frame is accepted
  task automatic snap_at_end(int s, longint limit);
    longint accept;
    logic [31:0] rdata;
    logic err;
    bit ok;
    release_held(s, limit, accept, ok);
    if (!ok) return;
    apb_at(accept, 1'b1, REG_STAT_SNAP, 32'h1, rdata, err, ok);
    $display("FIGURE snapshot_minus_delivery %0d", snap_cycle - delivery_cycle);
    if (!ok || snap_cycle != delivery_cycle)
      fail("STAT_SNAP write not placed in the cycle of the last egress beat");
  endtask

  // WIN_MEAN read d cycles after the delivery that completes a window
  task automatic win_read_at(int s, int d, longint limit);
    longint accept;
    logic [31:0] rdata;
    logic err;
    bit ok;
    if (win_count[s] + 1 != (1 << win_log2[s])) begin
      fail($sformatf("the next frame of stream %0d does not complete a window", s));
      return;
    end
    release_held(s, limit, accept, ok);
    if (!ok) return;
    apb_at(accept + d, 1'b0, s == 0 ? REG_WIN_MEAN0 : REG_WIN_MEAN1, 32'h0, rdata, err, ok);
    $display("FIGURE win_read_minus_window_%0d %0d (0x%h)", d, win_read_cycle - window_cycle,
             rdata);
    if (!ok || win_read_cycle - window_cycle != longint'(d))
      fail($sformatf("WIN_MEAN read not placed %0d cycles after the window", d));
  endtask

  // The arrival cycle of the WIN cause is found from o_irq, which follows IRQ_STATUS with the
  // same delay as after a W1C write. W1C writes then meet the arrival one cycle early, in its
  // cycle and one cycle late. Needs IRQ_ENABLE.WIN of the stream, windows of one frame and four
  // one-beat frames of stream s held at the egress.
  task automatic irq_meet(int s, longint limit);
    logic   [31:0] bit_mask = 32'(1) << (6 + s);
    logic   [31:0] rdata;
    logic          err;
    longint        accept;
    longint        rise;
    longint        write_edge;
    int            write_delay;
    int            arrival;
    bit            want;
    bit            ok;

    // Cause arrival seen at o_irq
    apb_write(REG_IRQ_STATUS, 32'hFF, 4'hF, 0);
    repeat (2) @(negedge clk);
    if (irq !== 1'b0) fail("o_irq high with IRQ_STATUS cleared");
    release_held(s, limit, accept, ok);
    if (!ok) return;
    while (irq !== 1'b1 && cycle - accept < longint'(win_latency + 20)) @(negedge clk);
    rise = cycle;
    if (irq !== 1'b1) begin
      fail("o_irq never rose after a window completed");
      return;
    end

    // Delay from a W1C write to o_irq
    apb_write(REG_IRQ_STATUS, bit_mask, 4'hF, 0);
    write_edge = cycle;
    while (irq !== 1'b0 && cycle - write_edge < 8) @(negedge clk);
    write_delay = int'(cycle - write_edge);
    arrival = int'(rise - accept) - write_delay;
    $display("FIGURE win_cause_after_delivery %0d irq_after_write %0d", arrival, write_delay);
    if (irq !== 1'b0) begin
      fail("o_irq stayed high after the W1C write");
      return;
    end

    // W1C writes around the arrival
    for (int offset = -1; offset <= 1; offset++) begin
      want = (offset <= 0);
      apb_write(REG_IRQ_STATUS, 32'hFF, 4'hF, 0);
      release_held(s, limit, accept, ok);
      if (!ok) return;
      apb_at(accept + arrival + offset, 1'b1, REG_IRQ_STATUS, bit_mask, rdata, err, ok);
      if (!ok || irq_write_cycle - delivery_cycle != longint'(arrival + offset)) begin
        fail($sformatf("W1C write not placed %0d cycles after the delivery", arrival + offset));
        continue;
      end
      repeat (win_latency + 4) @(negedge clk);
      apb_read(REG_IRQ_STATUS, rdata, err);
      $display("FIGURE win_cause_w1c_offset_%0d %0d", offset, (rdata & bit_mask) != 0);
      if (((rdata & bit_mask) != 0) != want)
        fail($sformatf(
             "WIN cause of stream %0d with its W1C write %0d cycles after its arrival: %s",
             s,
             offset,
             want ? "cleared, expected set" : "set, expected cleared"
             ));
    end
  endtask

  // SNAPSHOTS AT INGRESS EVENTS
  // Port p of NUM_PORTS is the encoder input
  function automatic bit port_ready(int p);
    return (p == NUM_PORTS) ? enc_ready : in_ready[p];
  endfunction

  function automatic string port_name(int p);
    return (p == NUM_PORTS) ? "encoder" : $sformatf("port%0d", p);
  endfunction

  initial for (int p = 0; p < NUM_PORTS; p++) unpark_delay[p] = -1;

  task automatic gate_reached(int p, longint limit, output bit ok);
    longint start = cycle;
    while (!gate_wait[p] && cycle - start < limit) @(negedge clk);
    ok = gate_wait[p];
    if (!ok) fail($sformatf("%s never reached its gated beat", port_name(p)));
  endtask

  task automatic gate_accepted(int p, longint target, output bit ok);
    repeat (8) if (gate_accept[p] < target) @(negedge clk);
    ok = (gate_accept[p] == target);
  endtask

  function automatic bit port_stalled(int p);
    return (p == NUM_PORTS) ? (enc_valid && !enc_ready) : (in_valid[p] && !in_ready[p]);
  endfunction

  // Waits for the gated first beat of input p with TREADY settled, offers it at target and
  // returns in the cycle in which a write with that many wait states must start, so that its
  // access cycle falls offset cycles from target.
  task automatic gate_write_start(int p, int offset, int waits, longint limit,
                                  output longint target, output bit ok);
    longint begun;
    int     high = 0;
    target = -1;
    gate_reached(p, limit, ok);
    if (!ok) return;
    begun = cycle;
    while (high < 8 && cycle - begun < limit) begin
      high = port_ready(p) ? high + 1 : 0;
      @(negedge clk);
    end
    if (high < 8) begin
      fail($sformatf("%s TREADY never stayed high before the gated beat", port_name(p)));
      ok = 1'b0;
      return;
    end
    target = cycle + 4 + waits + (offset < 0 ? -offset : 0);
    gate_accept[p] = -1;
    gate_go[p] = target - 1;
    while (cycle < target + offset - 2 - waits) @(negedge clk);
  endtask

  // A write whose access cycle falls offset cycles from the cycle in which the gated first
  // beat of input p is offered. With waits below 0 the wait states are measured on a write of
  // 0 to the same address first (COMMIT), and the write is started that much earlier.
  task automatic apb_gated(int p, int offset, logic [15:0] addr, logic [31:0] data, int waits,
                           longint limit);
    logic   [31:0] rdata;
    logic          err;
    longint        begun;
    longint        target;
    bit            ok;
    if (waits < 0) begin
      begun = cycle;
      apb_transfer(1'b1, addr, 32'h0, 4'hF, rdata, err);
      waits = int'(cycle - begun) - 2;
    end
    gate_write_start(p, offset, waits, limit, target, ok);
    if (!ok) return;
    apb_transfer(1'b1, addr, data, 4'hF, rdata, err);
    $display("FIGURE write_%h_meets_%s_offset_%0d waits %0d", addr, port_name(p), offset, waits);
    if (err) fail($sformatf("write %h got PSLVERR", addr));
    if (cycle != target + offset)
      fail($sformatf("write %h ended in cycle %0d, wanted %0d", addr, cycle, target + offset));
    gate_accepted(p, target, ok);
    if (!ok)
      fail($sformatf("%s gated beat taken in cycle %0d, offered for %0d", port_name(p),
                     gate_accept[p], target));
  endtask

  // A write placed offset cycles from the acceptance of the gated first beat of port p, and the
  // offset measured as the PREADY cycle less the acceptance cycle. With waits below 0 the wait
  // states of the last access to the same address are used, because a CT_WSEL write that opens
  // a bank cannot be repeated just to measure them.
  task automatic sync_gated(int p, int offset, logic [15:0] addr, logic [31:0] data, int waits,
                            longint limit);
    logic   [31:0] rdata;
    logic          err;
    longint        begun;
    longint        target;
    longint        ready_at;
    longint        measured;
    bit            ok;
    if (waits < 0) begin
      if (!apb_waits_at.exists(addr)) begin
        fail($sformatf("no earlier access to %h gives its wait states", addr));
        return;
      end
      waits = apb_waits_at[addr];
    end

    // Beat and write
    gate_write_start(p, offset, waits, limit, target, ok);
    if (!ok) return;
    apb_transfer(1'b1, addr, data, 4'hF, rdata, err);
    ready_at = cycle;
    begun = cycle;
    while (gate_accept[p] < 0 && cycle - begun < limit) @(negedge clk);

    // Measured offset
    measured = ready_at - gate_accept[p];
    $display("FIGURE sync_%h_%s_offset_%0d measured %0d waits %0d", addr, port_name(p), offset,
             measured, apb_waits_at[addr]);
    if (err) fail($sformatf("timed write %h = %h got PSLVERR", addr, data));
    if (gate_accept[p] < 0) fail($sformatf("%s gated beat never taken", port_name(p)));
    else if (measured != longint'(offset))
      fail($sformatf("write %h ended %0d cycles from the gated first beat, wanted %0d", addr,
                     measured, offset));
  endtask

  // The encoder input stalls on a frame's last beat while the coded output is held, and takes
  // it a fixed delay after the hold ends. The delay is measured here.
  longint cw_delay = -1;

  task automatic encoder_held(int cycles, longint limit, output bit ok);
    longint start = cycle;
    int     stalled = 0;
    while (stalled < cycles && cycle - start < limit) begin
      stalled = (port_stalled(NUM_PORTS) && offered_last[NUM_PORTS]) ? stalled + 1 : 0;
      @(negedge clk);
    end
    ok = (stalled >= cycles);
    if (!ok) fail("the encoder input never stalled on a last beat");
  endtask

  task automatic measure_cw_delay(int cycles, longint limit);
    longint resume_at;
    longint previous;
    longint start;
    bit     ok;
    if (NUM_PORTS != 1 || !cw_hold) begin
      fail("no held coded output");
      return;
    end
    encoder_held(cycles, limit, ok);
    if (!ok) return;
    previous = end_at[NUM_PORTS];
    resume_at = cycle + 1;
    cw_release_cycle = resume_at;
    start = cycle;
    while (end_at[NUM_PORTS] == previous && cycle - start < limit) @(negedge clk);
    cw_delay = end_at[NUM_PORTS] - resume_at;
    $display("FIGURE encoder_last_beat_after_release %0d backpressure %0d", cw_delay,
             end_bp[NUM_PORTS]);
    if (end_at[NUM_PORTS] == previous) fail("the held encoder frame never ended");
  endtask

  // STAT_SNAP offset cycles from the handshake of the gated beats of the ports in mask, all
  // in one cycle. TREADY comes from a flop, so after every port has shown it high for a while
  // with TVALID low, a beat offered for cycle target is taken in that cycle.
  task automatic snap_gated(int mask, int offset, int min_bp, longint limit);
    logic   [31:0] rdata;
    logic          err;
    longint        start;
    longint        target;
    longint        encoder_end = -1;
    int            high = 0;
    bit            ready;
    bit            ok;
    bit            by_output = (NUM_PORTS == 1) && mask[NUM_PORTS];
    int            gates = by_output ? mask & ~(1 << NUM_PORTS) : mask;
    if (by_output) begin
      if (cw_delay < 0) begin
        fail("no measured delay from the coded output release");
        return;
      end
      encoder_held(8, limit, ok);
      if (!ok) return;
    end
    for (int p = 0; p <= NUM_PORTS; p++) begin
      if (!gates[p]) continue;
      gate_reached(p, limit, ok);
      if (!ok) return;
    end
    start = cycle;
    while (high < 8 && cycle - start < limit) begin
      ready = 1'b1;
      for (int p = 0; p <= NUM_PORTS; p++) if (gates[p] && !port_ready(p)) ready = 1'b0;
      high = ready ? high + 1 : 0;
      @(negedge clk);
    end
    if (high < 8) begin
      fail("TREADY never stayed high before the gated beats");
      return;
    end
    target = cycle + 3 + (by_output ? cw_delay : 0);
    if (by_output) cw_release_cycle = target - cw_delay;
    for (int p = 0; p <= NUM_PORTS; p++) begin
      if (!gates[p]) continue;
      gate_accept[p] = -1;
      gate_go[p] = target - 1;
    end
    apb_at(target + offset, 1'b1, REG_STAT_SNAP, 32'h1, rdata, err, ok);
    if (by_output) begin
      while (cycle < target) @(negedge clk);
      encoder_end = end_at[NUM_PORTS];
      $display("FIGURE snap_encoder_last_offset_%0d backpressure %0d", offset,
               encoder_end == target ? end_bp[NUM_PORTS] : -1);
      if (encoder_end != target)
        fail($sformatf("held encoder frame ended in cycle %0d, expected %0d", encoder_end,
                       target));
      else if (end_bp[NUM_PORTS] < longint'(min_bp))
        fail($sformatf("encoder frame ended with %0d stall cycles, wanted at least %0d",
                       end_bp[NUM_PORTS], min_bp));
    end
    for (int p = 0; p <= NUM_PORTS; p++) begin
      if (!gates[p]) continue;
      gate_accepted(p, target, ok);
      if (!ok) begin
        fail($sformatf("%s gated beat taken in cycle %0d, offered for %0d", port_name(p),
                       gate_accept[p], target));
        continue;
      end
      if (gate_last[p]) begin
        $display("FIGURE snap_%s_last_offset_%0d backpressure %0d", port_name(p), offset,
                 gate_end_bp[p]);
        if (gate_end_bp[p] < 0) fail($sformatf("%s gated beat ended no frame", port_name(p)));
        else if (gate_end_bp[p] < longint'(min_bp))
          fail($sformatf("%s frame ended with %0d stall cycles, wanted at least %0d",
                         port_name(p), gate_end_bp[p], min_bp));
      end else
        $display("FIGURE snap_%s_first_offset_%0d stalls_before %0d", port_name(p), offset,
                 first_at[p] == target ? first_bp[p] : -1);
    end
    if (snap_cycle - target != longint'(offset))
      fail($sformatf("STAT_SNAP placed %0d cycles from the gated beats, wanted %0d",
                     snap_cycle - target, offset));
  endtask

  // ING_ABORT of the frame in progress in cycle target and STAT_SNAP offset cycles away, at
  // least two because one APB master has no closer access cycles. On an LLR port the next
  // frame's first beat is gated into the abort cycle, where TREADY must be low. The encoder
  // input gets it four cycles later, because its TREADY in the abort cycle is not specified.
  task automatic snap_abort(int p, int offset, int min_bp, longint limit);
    logic   [31:0] rdata;
    logic          err;
    longint        target;
    longint        offer;
    longint        closed_at;
    longint        closed_bp;
    logic   [31:0] mask = 32'(1) << ((p == NUM_PORTS) ? 1 : port_stream(p));
    bit            ok;
    gate_reached(p, limit, ok);
    if (!ok) return;
    if ((p == NUM_PORTS) ? !enc_bp_in_frame : !bp_in_frame[p]) begin
      fail($sformatf("%s has no frame in progress to abort", port_name(p)));
      return;
    end
    target = cycle + 4;
    offer = (p == NUM_PORTS) ? target + 4 : target;
    gate_accept[p] = -1;
    gate_go[p] = offer - 1;
    if (offset < 0) apb_at(target + offset, 1'b1, REG_STAT_SNAP, 32'h1, rdata, err, ok);
    apb_at(target, 1'b1, REG_ING_ABORT, mask, rdata, err, ok);
    if (!ok) fail("ING_ABORT write not placed");
    closed_at = end_at[p];
    closed_bp = end_bp[p];
    if (offset > 0) apb_at(target + offset, 1'b1, REG_STAT_SNAP, 32'h1, rdata, err, ok);
    gate_accepted(p, (p == NUM_PORTS) ? offer : offer + 1, ok);
    $display("FIGURE snap_%s_abort_offset_%0d backpressure %0d next_first_beat_after_abort %0d",
             port_name(p), offset, closed_at == target ? closed_bp : -1, gate_accept[p] - target);
    if (closed_at != target) fail($sformatf("%s abort closed no frame", port_name(p)));
    else if (closed_bp < longint'(min_bp))
      fail($sformatf("%s aborted frame had %0d stall cycles, wanted at least %0d", port_name(p),
                     closed_bp, min_bp));
    if (gate_accept[p] == target)
      fail($sformatf("%s took a beat in the cycle of the ING_ABORT write", port_name(p)));
    else if (gate_accept[p] < 0) fail($sformatf("%s first beat after the abort not taken", port_name(p)));
    if (snap_cycle - target != longint'(offset))
      fail($sformatf("STAT_SNAP placed %0d cycles from the ING_ABORT write, wanted %0d",
                     snap_cycle - target, offset));
  endtask

  // CORE_PARK cleared while port p's first beat waits for a buffer slot. With offset 99 the
  // delay to its acceptance is measured, and otherwise STAT_SNAP is placed offset cycles from
  // the acceptance that the last measured delay predicts.
  task automatic snap_unpark(int p, int offset, int min_bp, longint limit);
    logic   [31:0] rdata;
    logic          err;
    longint        target;
    longint        previous = first_at[p];
    longint        start;
    bit            ok;
    if (!first_wait_r[p]) begin
      fail($sformatf("port %0d has no first beat waiting", p));
      return;
    end
    target = cycle + 2;
    apb_at(target, 1'b1, REG_CORE_PARK, 32'h0, rdata, err, ok);
    if (!ok) fail("CORE_PARK write not placed");
    if (offset != 99) begin
      if (unpark_delay[p] < 0) begin
        fail($sformatf("no measured delay for port %0d", p));
        return;
      end
      apb_at(target + unpark_delay[p] + longint'(offset), 1'b1, REG_STAT_SNAP, 32'h1, rdata, err,
             ok);
    end
    start = cycle;
    while (first_at[p] == previous && cycle - start < limit) @(negedge clk);
    if (first_at[p] == previous) begin
      fail($sformatf("port %0d first beat never taken after CORE_PARK was cleared", p));
      return;
    end
    $display("FIGURE unpark_port%0d_delay %0d stalls_before %0d", p, first_at[p] - target,
             first_bp[p]);
    if (first_bp[p] < longint'(min_bp))
      fail($sformatf("port %0d first beat waited %0d cycles, wanted at least %0d", p, first_bp[p],
                     min_bp));
    if (offset == 99) unpark_delay[p] = first_at[p] - target;
    else begin
      $display("FIGURE snap_port%0d_first_offset_%0d stalls_before %0d", p, offset, first_bp[p]);
      if (first_at[p] - target != unpark_delay[p])
        fail($sformatf("port %0d first beat taken %0d cycles after CORE_PARK, measured %0d before",
                       p, first_at[p] - target, unpark_delay[p]));
      else if (snap_cycle - first_at[p] != longint'(offset))
        fail($sformatf("STAT_SNAP placed %0d cycles from the first beat, wanted %0d",
                       snap_cycle - first_at[p], offset));
    end
  endtask

  // CODEC COMMANDS
  function automatic longint coded_done_index();
    return (cw_expected.size() > 0) ? longint'(cw_expected[0].index) : longint'(1) << 40;
  endfunction

  task automatic codec_command_run(string cmd, string line);
    int a, b, c, d;
    case (cmd)
      "EGO": begin
        void'($sscanf(line, "EGO %d", a));
        enc_released = a;
      end
      "EWAIT": begin
        longint start = cycle;
        void'($sscanf(line, "EWAIT %d %d", a, b));
        while (enc_done < a && cycle - start < longint'(b)) @(negedge clk);
        if (enc_done < a)
          fail($sformatf("encoder source sent %0d frames, waited for %0d", enc_done, a));
      end
      "CWWAIT": begin
        longint start = cycle;
        void'($sscanf(line, "CWWAIT %d %d", a, b));
        drop_old_coded();
        while (coded_done_index() < a && cycle - start < longint'(b)) begin
          @(negedge clk);
          drop_old_coded();
        end
        if (coded_done_index() < a)
          fail($sformatf("coded frame %0d not sent", cw_expected[0].index));
      end
      "CWBP": begin
        void'($sscanf(line, "CWBP %d", a));
        cw_prob = a;
      end
      "CWPAT": begin
        // Coded output ready follows bit (cycle mod a) of mask b, and a of 0 returns to CWBP
        logic [63:0] mask = '0;
        void'($sscanf(line, "CWPAT %d %h", a, mask));
        cw_pat_len = a;
        cw_pat = mask;
      end
      "SYNCW": begin
        // Port a, offset b, address c, data d, wait states (-1 for the last seen) and a limit
        int waits;
        int limit;
        void'($sscanf(line, "SYNCW %d %d %h %h %d %d", a, b, c, d, waits, limit));
        sync_gated(a, b, 16'(c), 32'(d), waits, longint'(limit));
      end
      "APBIN": begin
        // Input a, offset b, address c, data d, then the wait states (-1 to measure) and a limit
        int waits;
        int limit;
        void'($sscanf(line, "APBIN %d %d %h %h %d %d", a, b, c, d, waits, limit));
        apb_gated(a, b, 16'(c), 32'(d), waits, longint'(limit));
      end
      "WAIT_CWMID": begin
        longint start = cycle;
        void'($sscanf(line, "WAIT_CWMID %d", a));
        while (cw_beat_index == 0 && cycle - start < longint'(a)) @(negedge clk);
        if (cw_beat_index == 0) fail("no coded frame was ever part sent");
      end
      "CWHOLD": begin
        void'($sscanf(line, "CWHOLD %d", a));
        cw_hold = a[0];
      end
      "EEND": begin
        longint start = cycle;
        void'($sscanf(line, "EEND %d", a));
        drop_old_coded();
        while ((enc_done < enc_loaded || cw_expected.size() > 0) && cycle - start < longint'(a)) begin
          @(negedge clk);
          drop_old_coded();
        end
        if (enc_done < enc_loaded)
          fail($sformatf("encoder source stuck after %0d of %0d frames", enc_done, enc_loaded));
        if (cw_expected.size() > 0)
          fail($sformatf(
               "%0d coded frames never sent (next is frame %0d)",
               cw_expected.size(),
               cw_expected[0].index
               ));
        repeat (20) @(negedge clk);
        if (cw_beat_index != 0) fail("partial coded frame at the end");
        $display("FIGURE coded_frames_checked %0d", cw_checked);
      end
      "EMARK": begin
        enc_stalls = 0;
        enc_tlasts = 0;
        cw_first = -1;
        cw_last_cycle = -1;
        cw_beats = 0;
      end
      "ETPUT": begin
        longint gaps;
        void'($sscanf(line, "ETPUT %d %d", a, b));
        gaps = (cw_beats > 0) ? cw_last_cycle - cw_first + 1 - cw_beats : 0;
        $display("FIGURE enc_frames %0d", enc_tlasts);
        $display("FIGURE enc_stalls_after_first_frame %0d", enc_stalls);
        $display("FIGURE cw_beats %0d", cw_beats);
        $display("FIGURE cw_cycles_first_to_last_beat %0d", gaps + cw_beats);
        $display("FIGURE cw_gaps %0d", gaps);
        if (cw_beats == 0 || enc_tlasts == 0) fail("no encoder frame since the mark");
        if (enc_stalls > a)
          fail(
              $sformatf(
              "encoder TREADY low with TVALID high for %0d cycles after the first frame", enc_stalls
              ));
        if (gaps > b) fail($sformatf("coded output idle for %0d cycles between beats", gaps));
      end
      "ESTEP": begin
        // Releases one frame at a time until a first beat is held, then skips the rest
        int hold;
        int stopped = -1;
        void'($sscanf(line, "ESTEP %d %d %d %d", a, b, c, hold));
        for (int token = a; token <= b; token++) begin
          int done_before = enc_done;
          int held = 0;
          enc_released = token;
          while (enc_done == done_before && held < hold) begin
            @(negedge clk);
            held = enc_first_wait_r ? held + 1 : 0;
          end
          if (held >= hold) begin
            stopped = token;
            break;
          end
        end
        if (stopped < 0) fail("the encoder input never held a first beat");
        else begin
          int e = 0;
          $display("FIGURE enc_frames_before_held_beat %0d", stopped - a);
          enc_skip_low  = stopped + 1;
          enc_skip_high = b;
          while (e < cw_expected.size()) begin
            if (cw_expected[e].index > c + stopped - a && cw_expected[e].index <= c + b - a)
              cw_expected.delete(e);
            else e++;
          end
        end
      end
      "EFIRST": begin
        if (!enc_first_valid) fail("no encoder beat in the first cycle after reset");
        else if (!enc_first_fire) fail("encoder beat not accepted in the first cycle after reset");
      end
      "STATCHK": begin
        int nonzero = 0;
        void'($sscanf(line, "STATCHK %d %d", a, b));
        stat_check(a, b, nonzero);
      end
      "STATALL": begin
        // A snapshot under traffic must hold at least a frames, so the check cannot pass idle
        int nonzero = 0;
        a = 0;
        void'($sscanf(line, "STATALL %d", a));
        for (int s = 0; s < 2; s++) for (int e = 0; e < 16; e++) stat_check(s, e, nonzero);
        snap_read = 1'b1;
        $display("FIGURE stat_snapshots %0d frames %0d parity_fail %0d corrected %0d", snapshots,
                 stat_total(STAT_FRAMES), stat_total(STAT_PARITY_FAIL), stat_total(STAT_CORRECTED));
        $display("FIGURE stat_gov_cut %0d backpressure %0d nonzero %0d", stat_total(STAT_GOV_CUT),
                 stat_total(STAT_BACKPRESSURE), nonzero);
        if (a > 0) $display("FIGURE stat_snapshot_cycles_after_delivery %0d", snap_after_delivery);
        if (stat_total(STAT_FRAMES) < a)
          fail($sformatf(
               "snapshot holds %0d frames, expected at least %0d", stat_total(STAT_FRAMES), a));
      end
      "STATPART": begin
        // Up to four counters of every set, which counts as reading the interval
        int count = $sscanf(line, "STATPART %d %d %d %d", a, b, c, d);
        int counters[4] = '{a, b, c, d};
        for (int i = 0; i < count; i++) stat_counter_check(counters[i]);
        snap_read = 1'b1;
        $display("FIGURE stat_part_snapshot %0d backpressure %0d frames %0d", snapshots,
                 stat_total(STAT_BACKPRESSURE), stat_total(STAT_FRAMES));
      end
      "STATMIN": begin
        // The snapshot has at least a counts of counter b, so a test cannot pass on an idle run
        void'($sscanf(line, "STATMIN %d %d", a, b));
        if (stat_total(b) < a)
          fail($sformatf(
               "counter %0d totals %0d in the snapshot, expected at least %0d", b, stat_total(b), a
               ));
      end
      "STATRUN": begin
        // Counter b since reset, over stream c or both streams, is at least a
        c = -1;
        void'($sscanf(line, "STATRUN %d %d %d", a, b, c));
        $display("FIGURE stat_run_counter%0d_stream%0d %0d", b, c, stat_run_total(b, c));
        if (stat_run_total(b, c) < a)
          fail($sformatf(
               "counter %0d of stream %0d totals %0d since reset, expected at least %0d",
               b,
               c,
               stat_run_total(
                   b, c
               ),
               a
               ));
      end
      "STATMODEL": begin
        // Count of the model's expected frames for stream a, entry b, counter c since reset
        void'($sscanf(line, "STATMODEL %d %d %d %d", a, b, c, d));
        model_checks++;
        if (32'(stat_run[a][b][c]) != 32'(d))
          fail($sformatf(
               "stream %0d entry %0d counter %0d: testbench counted %0d, model has %0d",
               a,
               b,
               c,
               stat_run[a][b][c],
               d
               ));
      end
      "STATDONE": begin
        // Every interval since reset was read in full, and there were at least a of them
        void'($sscanf(line, "STATDONE %d", a));
        $display("FIGURE stat_intervals %0d unread %0d model_counts %0d", snapshots,
                 snapshots_unread + !snap_read, model_checks);
        if (snapshots < a) fail($sformatf("%0d snapshots, expected at least %0d", snapshots, a));
        if (snapshots_unread > 0 || !snap_read)
          fail($sformatf("%0d intervals were never read", snapshots_unread + !snap_read));
      end
      "WINLAT": void'($sscanf(line, "WINLAT %d", win_latency));
      "SNAPEND": begin
        void'($sscanf(line, "SNAPEND %d %d", a, b));
        snap_at_end(a, longint'(b));
      end
      "WINREAD": begin
        void'($sscanf(line, "WINREAD %d %d %d", a, b, c));
        win_read_at(a, b, longint'(c));
      end
      "IRQMEET": begin
        void'($sscanf(line, "IRQMEET %d %d", a, b));
        irq_meet(a, longint'(b));
      end
      "WINSUM": $display("FIGURE win_reads_checked %0d", win_reads);
      "GATE": begin
        // Port a (NUM_PORTS for the encoder) holds beat c (1 last, 0 first) of its frame b
        void'($sscanf(line, "GATE %d %d %d", a, b, c));
        gate_index[a] = b;
        gate_last[a]  = c[0];
      end
      "CWDELAY": begin
        void'($sscanf(line, "CWDELAY %d %d", a, b));
        measure_cw_delay(a, longint'(b));
      end
      "SNAPIN": begin
        // Ports in mask a, snapshot offset b. Bit NUM_PORTS is the encoder frame held on its
        // last beat, which is released through the coded output.
        void'($sscanf(line, "SNAPIN %d %d %d %d", a, b, c, d));
        snap_gated(a, b, c, longint'(d));
      end
      "SNAPABORT": begin
        void'($sscanf(line, "SNAPABORT %d %d %d %d", a, b, c, d));
        snap_abort(a, b, c, longint'(d));
      end
      "SNAPUNPARK": begin
        void'($sscanf(line, "SNAPUNPARK %d %d %d %d", a, b, c, d));
        snap_unpark(a, b, c, longint'(d));
      end
      "STEPDROP": begin
        // STEP sees one frame finish per token, and the frames alternate bad and good, so the
        // held first beat is a bad header exactly when it follows an even number of frames
        logic [31:0] rdata;
        logic        err;
        void'($sscanf(line, "STEPDROP %d", a));
        apb_read(port_stream(a) == 0 ? REG_HDR_DROP0 : REG_HDR_DROP1, rdata, err);
        $display("FIGURE hdr_drop_while_held %0d", rdata);
        if (step_stopped[a] % 2 != 0 || rdata != 32'(step_stopped[a] / 2))
          fail($sformatf(
               "held beat follows %0d frames with HDR_DROP %0d, so a good header waits",
               step_stopped[a],
               rdata
               ));
      end
      default:  ;
    endcase
  endtask

  task automatic codec_command(input string cmd, input string line, output bit known);
    known = 1'b1;
    case (cmd)
      "EGO", "EWAIT", "CWWAIT", "CWBP", "CWHOLD", "EEND", "EMARK", "ETPUT", "ESTEP", "EFIRST", "STATCHK",
          "STATALL", "STATMIN", "STATRUN", "STATMODEL", "STATDONE", "WINLAT", "SNAPEND", "WINREAD",
          "IRQMEET", "WINSUM", "STEPDROP", "STATPART", "GATE", "CWDELAY", "SNAPIN", "SNAPABORT", "SNAPUNPARK",
          "CWPAT", "WAIT_CWMID", "APBIN", "SYNCW":
      codec_command_run(cmd, line);
      default: known = 1'b0;
    endcase
  endtask

  initial begin
    string dir;
    int unsigned seed = 1;
    void'($value$plusargs("test=%s", dir));
    void'($value$plusargs("seed=%d", seed));
    cw_rng   = new(seed ^ 32'h5EED_C0DE);
    test_dir = dir;
    load_encoder();
    load_coded();
    fork
      enc_run();
      cw_sink_run();
    join_none
  end

  // MAIN
  initial begin
    int unsigned seed = 1;
    if (!$value$plusargs("test=%s", test_dir)) $fatal(1, "no +test= directory");
    void'($value$plusargs("seed=%d", seed));
    sink_rng = new(seed);
    for (int p = 0; p < NUM_PORTS; p++) begin
      source_box[p] = new();
      released[p] = 0;
      frames_done[p] = 0;
      frames_loaded[p] = 0;
      skip_low[p] = -1;
      skip_high[p] = -2;
      load_sources(p);
    end
    for (int s = 0; s < 2; s++) load_expected(s);

    for (int p = 0; p < NUM_PORTS; p++) begin
      fork
        automatic int port = p;
        source_run(port);
      join_none
    end
    fork
      sink_run();
    join_none

    // Reset from random initial state
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    phase = 0;
    rst_n = 1'b1;

    run_script();
    finished = 1'b1;
    for (int s = 0; s < 2; s++)
      if (checked[s] > 0) $display("FIGURE stream%0d_frames_checked %0d", s, checked[s]);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "test failed");
    end
  end

endmodule
