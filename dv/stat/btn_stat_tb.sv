// Cycle-file testbench of the statistics unit.
module btn_stat_tb;
  import btn_pkg::*;

  parameter int BUILD = BUILD_TRX;
  parameter bit HARQ = 1'b0;

  localparam int RESET_CYCLES = 4;
  localparam int DRAIN_CYCLES = 8;
  localparam int READ_COUNTERS = HARQ ? STAT_FH_COUNTERS : STAT_COUNTERS;
  localparam int READS_PER_WINDOW = NUM_STREAMS * MCS_ENTRIES * READ_COUNTERS;

  logic                                                 clk = 1'b0;
  logic                                                 rst_n = 1'b0;
  logic           [   NUM_STREAMS-1:0]                  in_valid = '0;
  logic           [   NUM_STREAMS-1:0]                  in_ready = '0;
  logic           [   NUM_STREAMS-1:0]                  in_last = '0;
  logic           [   NUM_STREAMS-1:0][    ENTRY_W-1:0] in_entry = '0;
  logic           [   NUM_STREAMS-1:0]                  in_abort = '0;
  logic                                                 out_valid = 1'b0;
  logic                                                 out_ready = 1'b0;
  logic                                                 out_last = 1'b0;
  egress_status_t                                       out_status = '0;
  harq_status_t                                         out_harq = '0;
  logic                                                 cw_done = 1'b0;
  logic           [       ENTRY_W-1:0]                  cw_entry = '0;
  logic                                                 snapshot = 1'b0;
  logic           [   NUM_STREAMS-1:0][ WIN_LOG2_W-1:0] win_log2n = '0;
  logic                                                 win_restart = 1'b0;
  logic           [   NUM_STREAMS-1:0][ WIN_MEAN_W-1:0] win_mean;
  logic           [   NUM_STREAMS-1:0][WIN_COUNT_W-1:0] win_count;
  logic           [   NUM_STREAMS-1:0]                  win_done;
  logic                                                 rd_req = 1'b0;
  logic                                                 rd_stream = 1'b0;
  logic           [       ENTRY_W-1:0]                  rd_entry = '0;
  logic           [STAT_COUNTER_W-1:0]                  rd_counter = '0;
  logic                                                 rd_ack;
  logic           [        STAT_W-1:0]                  rd_data;

  always #1 clk = !clk;

  // WINDOW LOG
  // A pulse of o_win_done and every change of the mean and count are logged
  // with the cycle in which they are seen, so the test can check the latency.
  int                                      log_fd;
  logic [NUM_STREAMS-1:0][ WIN_MEAN_W-1:0] last_mean = '0;
  logic [NUM_STREAMS-1:0][WIN_COUNT_W-1:0] last_count = '0;

  function automatic void log_window(int cycle);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (win_done[s]) $fdisplay(log_fd, "D %0d %0d", s, cycle);
      if (win_mean[s] != last_mean[s] || win_count[s] != last_count[s]) begin
        $fdisplay(log_fd, "W %0d %0d %0d %0d", s, win_mean[s], win_count[s], cycle);
      end
      last_mean[s]  = win_mean[s];
      last_count[s] = win_count[s];
    end
  endfunction

  btn_stat #(
      .BUILD(BUILD),
      .HARQ (HARQ)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_in_valid(in_valid),
      .i_in_ready(in_ready),
      .i_in_last(in_last),
      .i_in_entry(in_entry),
      .i_in_abort(in_abort),
      .i_out_valid(out_valid),
      .i_out_ready(out_ready),
      .i_out_last(out_last),
      .i_out_status(out_status),
      .i_out_harq(out_harq),
      .i_cw_done(cw_done),
      .i_cw_entry(cw_entry),
      .i_snapshot(snapshot),
      .i_win_log2n(win_log2n),
      .i_win_restart(win_restart),
      .o_win_mean(win_mean),
      .o_win_count(win_count),
      .o_win_done(win_done),
      .i_rd_req(rd_req),
      .i_rd_stream(rd_stream),
      .i_rd_entry(rd_entry),
      .i_rd_counter(rd_counter),
      .o_rd_ack(rd_ack),
      .o_rd_data(rd_data)
  );

  // STIMULUS AND LOG
  // Line c of the cycle file holds the inputs sampled at the end of cycle c,
  // counted from the first cycle after reset. Each read window reads every
  // counter once, in order, with a free cycle between reads.
  initial begin
    string stim_path;
    string reads_path;
    string log_path;
    int stim_fd;
    int reads_fd;
    int request_cycle = 0;
    int cycle = 0;
    int fields;
    int windows[$];
    int window = -1;
    int read_index = 0;
    bit reading = 1'b0;
    bit ack_seen = 1'b0;
    int v[2], r[2], l[2], e[2], a[2];
    int ov, ordy, ol, cw, cwe, snap, restart, lg0, lg1;
    logic [31:0] status;

    if (!$value$plusargs(
            "stim=%s", stim_path
        ) || !$value$plusargs(
            "reads=%s", reads_path
        ) || !$value$plusargs(
            "log=%s", log_path
        )) begin
      $fatal(1, "usage: +stim=FILE +reads=FILE +log=FILE");
    end
    stim_fd  = $fopen(stim_path, "r");
    reads_fd = $fopen(reads_path, "r");
    log_fd   = $fopen(log_path, "w");
    if (stim_fd == 0 || reads_fd == 0 || log_fd == 0) $fatal(1, "cannot open the test files");
    while (!$feof(
        reads_fd
    )) begin
      int start;
      if ($fscanf(reads_fd, "%d\n", start) == 1) windows.push_back(start);
    end

    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      fields = $fscanf(
          stim_fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %h %d %d %d %d %d %d\n",
          v[0],
          r[0],
          l[0],
          e[0],
          a[0],
          v[1],
          r[1],
          l[1],
          e[1],
          a[1],
          ov,
          ordy,
          ol,
          status,
          cw,
          cwe,
          snap,
          restart,
          lg0,
          lg1
      );
      if (fields != 20) break;

      log_window(cycle);

      for (int s = 0; s < NUM_STREAMS; s++) begin
        in_valid[s] = v[s][0];
        in_ready[s] = r[s][0];
        in_last[s]  = l[s][0];
        in_entry[s] = ENTRY_W'(e[s]);
        in_abort[s] = a[s][0];
      end
      out_valid   = ov[0];
      out_ready   = ordy[0];
      out_last    = ol[0];
      out_status  = egress_status_t'(status[TUSER_OUT_W-1:0]);
      out_harq    = harq_status_t'(status[TUSER_OUT_W+:HARQ_STATUS_W]);
      cw_done     = cw[0];
      cw_entry    = ENTRY_W'(cwe);
      snapshot    = snap[0];
      win_restart = restart[0];
      win_log2n   = {WIN_LOG2_W'(lg1), WIN_LOG2_W'(lg0)};

      // Reads. The request stays high in its acknowledge cycle and drops for
      // one cycle after it.
      if (rd_ack && !(reading && rd_req && !ack_seen)) begin
        $fdisplay(log_fd, "X %0d", cycle);
      end
      if (ack_seen) begin
        rd_req   = 1'b0;
        ack_seen = 1'b0;
        if (read_index == READS_PER_WINDOW) reading = 1'b0;
      end else if (reading && rd_req && rd_ack) begin
        $fdisplay(log_fd, "R %0d %0d %0d %0d %0d %0d %0d", window, rd_stream, rd_entry, rd_counter,
                  rd_data, cycle, request_cycle);
        read_index++;
        ack_seen = 1'b1;
      end else if (reading && !rd_req) begin
        rd_stream     = 1'(read_index / (MCS_ENTRIES * READ_COUNTERS));
        rd_entry      = ENTRY_W'((read_index / READ_COUNTERS) % MCS_ENTRIES);
        rd_counter    = STAT_COUNTER_W'(read_index % READ_COUNTERS);
        rd_req        = 1'b1;
        request_cycle = cycle;
      end
      if (!reading && windows.size() > 0 && windows[0] <= cycle) begin
        window++;
        void'(windows.pop_front());
        $fdisplay(log_fd, "S %0d %0d", window, cycle);
        reading    = 1'b1;
        read_index = 0;
      end
      if (snapshot) $fdisplay(log_fd, "P %0d", cycle);

      @(negedge clk);
      cycle++;
    end

    // Drain the pipelines with idle inputs
    in_valid    = '0;
    in_abort    = '0;
    out_valid   = 1'b0;
    cw_done     = 1'b0;
    snapshot    = 1'b0;
    win_restart = 1'b0;
    repeat (DRAIN_CYCLES) begin
      @(negedge clk);
      cycle++;
      log_window(cycle);
    end

    for (int s = 0; s < NUM_STREAMS; s++) begin
      $fdisplay(log_fd, "F %0d %0d %0d", s, win_mean[s], win_count[s]);
    end
    $fdisplay(log_fd, "E %0d %0d", cycle, reading);
    $fclose(log_fd);
    $finish;
  end

endmodule
