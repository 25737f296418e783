// Command-file testbench of the register block with stand-in code table and statistics.
module btn_csr_tb;
  import btn_pkg::*;

  parameter int BUILD = BUILD_TRX;
  parameter bit HARQ = 1'b0;
  parameter int NUM_CORES = 8;

  localparam int Z = 16;
  localparam int SLOTS = 4;
  localparam int ROB_DEPTH = 72;
  localparam int TIMEOUT = 50;
  localparam int RESPONSE_DELAY = 2;  // cycles from a request to its acknowledge
  localparam logic [HARQ_PROCS-1:0] HARQ_VALID_VALUE = 16'hC35A;

  logic                                           clk = 1'b0;
  logic                                           rst_n = 1'b0;
  logic                                           psel = 1'b0;
  logic                                           penable = 1'b0;
  logic                                           pwrite = 1'b0;
  logic      [    APB_ADDR_W-1:0]                 paddr = '0;
  logic      [              31:0]                 pwdata = '0;
  logic                                           pready;
  logic      [              31:0]                 prdata;
  logic                                           pslverr;
  logic                                           irq;
  logic                                           ct_req;
  logic                                           ct_write;
  logic      [    APB_ADDR_W-1:0]                 ct_addr;
  logic      [              31:0]                 ct_wdata;
  logic                                           ct_ack = 1'b0;
  mcs_map_t  [   NUM_STREAMS-1:0]                 map_shadow;
  logic                                           early_term;
  logic      [   NUM_STREAMS-1:0]                 abort;
  logic      [   NUM_STREAMS-1:0]                 abort_next;
  logic      [    HARQ_PROCS-1:0]                 harq_flush;
  logic                                           harq_miss = 1'b0;
  logic      [     NUM_CORES-1:0]                 core_park;
  gov_cfg_t  [   NUM_STREAMS-1:0]                 gov_cfg;
  disp_cfg_t                                      disp_cfg;
  logic                                           stat_snapshot;
  logic      [   NUM_STREAMS-1:0][WIN_LOG2_W-1:0] win_log2n;
  logic                                           win_restart;
  logic      [   NUM_STREAMS-1:0]                 win_done = '0;
  logic                                           st_req;
  logic                                           st_stream;
  logic      [       ENTRY_W-1:0]                 st_entry;
  logic      [STAT_COUNTER_W-1:0]                 st_counter;
  logic                                           st_ack = 1'b0;
  logic      [        STAT_W-1:0]                 st_rdata = '0;

  always #1 clk = !clk;

  btn_csr #(
      .Z(Z),
      .BUILD(BUILD),
      .HARQ(HARQ),
      .NUM_CORES(NUM_CORES),
      .SLOTS(SLOTS),
      .NUM_CODES(8),
      .ROB_DEPTH(ROB_DEPTH),
      .LBUF_OCC_W(5),
      .ROB_OCC_W(7)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_psel(psel),
      .i_penable(penable),
      .i_pwrite(pwrite),
      .i_paddr(paddr),
      .i_pwdata(pwdata),
      .i_pstrb(4'hF),
      .i_pprot(3'd0),
      .o_pready(pready),
      .o_prdata(prdata),
      .o_pslverr(pslverr),
      .o_irq(irq),
      .o_ct_req(ct_req),
      .o_ct_write(ct_write),
      .o_ct_addr(ct_addr),
      .o_ct_wdata(ct_wdata),
      .i_ct_ack(ct_ack),
      .i_ct_rdata(32'hC7C7_0000 | 32'(ct_addr)),
      .i_ct_err(1'b0),
      .o_map_shadow(map_shadow),
      .i_commit_pending('0),
      .i_commit_landed('0),
      .o_early_term(early_term),
      .o_abort(abort),
      .o_abort_next(abort_next),
      .i_hdr_err('0),
      .i_len_err('0),
      .o_harq_flush(harq_flush),
      .i_harq_valid(HARQ_VALID_VALUE),
      .i_harq_miss(harq_miss),
      .o_core_park(core_park),
      .i_core_busy('0),
      .i_lbuf_occupancy({5'd2, 5'd1}),
      .i_lbuf_peak(5'd3),
      .i_rob_occupancy(7'd5),
      .i_rob_peak(7'd9),
      .o_gov_cfg(gov_cfg),
      .i_gov_limit({4'd7, 4'd5}),
      .o_disp_cfg(disp_cfg),
      .o_stat_snapshot(stat_snapshot),
      .o_win_log2n(win_log2n),
      .o_win_restart(win_restart),
      .i_win_mean({12'h456, 12'h123}),
      .i_win_count({16'h2222, 16'h1111}),
      .i_win_done(win_done),
      .o_st_req(st_req),
      .o_st_stream(st_stream),
      .o_st_entry(st_entry),
      .o_st_counter(st_counter),
      .i_st_ack(st_ack),
      .i_st_rdata(st_rdata)
  );

  // STAND-IN RESPONDERS
  int ct_wait = 0;
  int st_wait = 0;

  always_ff @(posedge clk) begin
    ct_ack  <= 1'b0;
    st_ack  <= 1'b0;
    ct_wait <= ct_req && !ct_ack ? ct_wait + 1 : 0;
    st_wait <= st_req && !st_ack ? st_wait + 1 : 0;
    if (ct_req && !ct_ack && ct_wait == RESPONSE_DELAY - 1) ct_ack <= 1'b1;
    if (st_req && !st_ack && st_wait == RESPONSE_DELAY - 1) begin
      st_ack   <= 1'b1;
      st_rdata <= 32'h5A00_0000 | (32'(st_stream) << 16) | (32'(st_entry) << 8) | 32'(st_counter);
    end
  end

  // OUTPUT EVENTS
  // Pulses seen outside the transfer that should cause them are counted.
  int snapshots = 0;
  int restarts = 0;
  int flushes = 0;

  always @(posedge clk) begin
    if (rst_n && stat_snapshot) snapshots++;
    if (rst_n && win_restart) restarts++;
    if (rst_n && (harq_flush != '0)) flushes++;
  end

  // Causes 0 and 1 are the WIN causes of the streams, and cause 2 is a HARQ miss
  task automatic raise_cause(input int cause);
    if (cause >= NUM_STREAMS) harq_miss = 1'b1;
    else if (cause >= 0) win_done[cause] = 1'b1;
  endtask

  task automatic clear_causes();
    win_done  = '0;
    harq_miss = 1'b0;
  endtask

  // TRANSFERS
  int log_fd;

  task automatic transfer(input bit write, input logic [15:0] addr, input logic [31:0] data,
                          input bit setup_in_reset, input int cause);
    int waits = 0;
    bit snap_seen;
    logic [HARQ_PROCS-1:0] flush_seen;
    logic [NUM_STREAMS-1:0] next_seen;
    logic [NUM_STREAMS-1:0] abort_seen;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    #0.5 next_seen = abort_next;
    @(negedge clk);
    if (setup_in_reset) rst_n = 1'b1;
    penable = 1'b1;
    #0.5;
    forever begin
      if (pready || waits >= TIMEOUT) break;
      @(negedge clk);
      waits++;
    end
    snap_seen  = stat_snapshot;
    abort_seen = abort;
    flush_seen = harq_flush;
    raise_cause(cause);
    $fdisplay(log_fd, "%s %h %h %h %0d %0d %0d %0d %0d %h %0d", write ? "W" : "R", addr,
              write ? data : prdata, pslverr, waits, snap_seen, next_seen, snapshots, restarts,
              flush_seen, flushes);
    @(negedge clk);
    clear_causes();
    psel    = 1'b0;
    penable = 1'b0;
    $fdisplay(log_fd, "O %h %h %h %h %h %h %h %0d %0d", gov_cfg[0], gov_cfg[1], disp_cfg,
              win_log2n, core_park, early_term, irq, win_restart, abort_seen);
  endtask

  initial begin
    string cmd_path;
    string log_path;
    int cmd_fd;
    string op;
    int addr;
    int data;
    int extra;

    if (!$value$plusargs("cmd=%s", cmd_path) || !$value$plusargs("log=%s", log_path)) begin
      $fatal(1, "usage: +cmd=FILE +log=FILE");
    end
    cmd_fd = $fopen(cmd_path, "r");
    log_fd = $fopen(log_path, "w");
    if (cmd_fd == 0 || log_fd == 0) $fatal(1, "cannot open the test files");
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    while ($fscanf(
        cmd_fd, "%s %h %h %d\n", op, addr, data, extra
    ) == 4) begin
      case (op)
        "W": transfer(1'b1, 16'(addr), data, 1'b0, extra);
        "R": transfer(1'b0, 16'(addr), '0, 1'b0, extra);
        "RSTW", "RSTR": begin
          rst_n = 1'b0;
          repeat (2) @(negedge clk);
          transfer(op == "RSTW", 16'(addr), data, 1'b1, -1);
        end
        "WIN": begin
          raise_cause(extra);
          @(negedge clk);
          clear_causes();
          @(negedge clk);
        end
        default: $fatal(1, "unknown command %s", op);
      endcase
    end
    $fdisplay(log_fd, "E %0d %0d %0d", snapshots, restarts, flushes);
    $fclose(log_fd);
    $finish;
  end

endmodule
