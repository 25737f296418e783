module btn_trx_duplex_tb
  import btn_pkg::*;
#(
    parameter int Z = 16
);
  localparam int LLR_BEAT_W = 8 * Z * LLR_W;
  localparam int INFO_W = COLS_PER_BEAT * Z;
  localparam int CW_W = COLS_PER_WORD * Z;
  localparam int LLR_BEATS = 5;
  localparam int INFO_BEATS = 2;  // rate 3/4: 30Z information bits
  localparam int CW_BEATS = 5;
  localparam int PACE_GAIN = INFO_BEATS;  // encoder source: two beats every five cycles
  localparam int PACE_COST = CW_BEATS;
  localparam int WATCHDOG = 3000;
  localparam int APB_TIMEOUT = 100;
  localparam int MAX_REPORTS = 20;

  // DUT SIGNALS
  logic                       clk;
  logic                       rst_n;
  logic                       llr_valid;
  logic                       llr_ready;
  logic [     LLR_BEAT_W-1:0] llr_data;
  logic                       llr_last;
  logic                       out_valid;
  logic [       INFO_W-1:0]   out_data;
  logic [     INFO_W/8-1:0]   out_keep;
  logic                       out_last;
  logic [  TUSER_OUT_W-1:0]   out_user;
  logic                       enc_valid;
  logic                       enc_ready;
  logic [       INFO_W-1:0]   enc_data;
  logic [     INFO_W/8-1:0]   enc_keep;
  logic                       enc_last;
  logic                       cw_valid;
  logic [         CW_W-1:0]   cw_data;
  logic [       CW_W/8-1:0]   cw_keep;
  logic                       cw_last;
  logic [   TUSER_CW_W-1:0]   cw_user;
  logic                       psel;
  logic                       penable;
  logic [   APB_ADDR_W-1:0]   paddr;
  logic [             31:0]   pwdata;
  logic                       pready;
  logic [             31:0]   prdata;
  logic                       pslverr;
  logic                       irq;

  btn_trx #(
      .Z(Z)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_llr_tvalid(llr_valid),
      .o_llr_tready(llr_ready),
      .i_llr_tdata (llr_data),
      .i_llr_tkeep ('1),
      .i_llr_tlast (llr_last),
      .i_llr_tuser (TUSER_IN_W'(0)),
      .o_out_tvalid(out_valid),
      .i_out_tready(1'b1),
      .o_out_tdata (out_data),
      .o_out_tkeep (out_keep),
      .o_out_tlast (out_last),
      .o_out_tuser (out_user),
      .i_enc_tvalid(enc_valid),
      .o_enc_tready(enc_ready),
      .i_enc_tdata (enc_data),
      .i_enc_tkeep (enc_keep),
      .i_enc_tlast (enc_last),
      .i_enc_tuser (TUSER_IN_W'(1 << ENTRY_W)),
      .o_cw_tvalid (cw_valid),
      .i_cw_tready (1'b1),
      .o_cw_tdata  (cw_data),
      .o_cw_tkeep  (cw_keep),
      .o_cw_tlast  (cw_last),
      .o_cw_tuser  (cw_user),
      .i_psel      (psel),
      .i_penable   (penable),
      .i_pwrite    (1'b1),
      .i_paddr     (paddr),
      .i_pwdata    (pwdata),
      .i_pstrb     (4'hF),
      .i_pprot     (3'b000),
      .o_pready    (pready),
      .o_prdata    (prdata),
      .o_pslverr   (pslverr),
      .o_irq       (irq)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // VECTORS
  int                     num_frames;
  logic [     APB_ADDR_W-1:0] write_addr[$];
  logic [           31:0] write_data[$];
  logic [ LLR_BEAT_W-1:0] llr_beats [$];
  logic [   INFO_W/8-1:0] info_keep [$];
  logic [     INFO_W-1:0] info_beats[$];
  logic [       CW_W-1:0] cw_beats  [$];

  task automatic read_vectors(string path);
    int fd;
    string token;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(fd, "%s", token) == 1) begin
      if (token == "duplex") begin
        void'($fscanf(fd, "%d", num_frames));
      end else if (token == "w") begin
        logic [APB_ADDR_W-1:0] addr;
        logic [31:0] data;
        void'($fscanf(fd, "%h %h", addr, data));
        write_addr.push_back(addr);
        write_data.push_back(data);
      end else if (token == "frame") begin
        int index;
        void'($fscanf(fd, "%d", index));
      end else if (token == "llr") begin
        logic [LLR_BEAT_W-1:0] data;
        void'($fscanf(fd, "%h", data));
        llr_beats.push_back(data);
      end else if (token == "info") begin
        logic [INFO_W/8-1:0] keep;
        logic [INFO_W-1:0] data;
        void'($fscanf(fd, "%h %h", keep, data));
        info_keep.push_back(keep);
        info_beats.push_back(data);
      end else if (token == "cw") begin
        logic [CW_W-1:0] data;
        void'($fscanf(fd, "%h", data));
        cw_beats.push_back(data);
      end else if (token == "end") begin
        break;
      end
    end
    $fclose(fd);
  endtask

  int errors;
  int cycle;

  function automatic void report(string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("  ERROR cycle %0d: %s", cycle, message);
  endfunction

  // REGISTER SETUP
  task automatic apb_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    int waits;
    @(posedge clk);
    #1;
    psel = 1'b1;
    penable = 1'b0;
    paddr = addr;
    pwdata = data;
    @(posedge clk);
    #1;
    penable = 1'b1;
    waits = 0;
    do begin
      @(negedge clk);
      waits++;
    end while (!pready && waits < APB_TIMEOUT);
    if (!pready || pslverr) report($sformatf("write %h = %h failed", addr, data));
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // TRAFFIC
  int llr_sent;  // LLR beats accepted
  int enc_sent;  // encoder beats accepted
  int out_seen;  // egress beats
  int cw_seen;  // coded beats
  int tokens;
  int llr_low;  // TREADY low with TVALID high, LLR port
  int enc_low;  // same, encoder port
  int cw_idle;  // no coded beat while one is due
  int out_first_last;
  int out_last_last;
  int cw_first_last;
  int cw_last_last;
  int last_progress;

  task automatic drive_sources(bit llr_taken, bit enc_taken);
    if (llr_taken) llr_sent++;
    if (enc_taken) begin
      enc_sent++;
      tokens -= PACE_COST;
    end
    tokens = (tokens + PACE_GAIN > 2 * PACE_COST) ? 2 * PACE_COST : tokens + PACE_GAIN;

    llr_valid = (llr_sent < num_frames * LLR_BEATS);
    if (llr_valid) begin
      llr_data = llr_beats[llr_sent];
      llr_last = (llr_sent % LLR_BEATS == LLR_BEATS - 1);
    end

    if (!(enc_valid && !enc_taken)) begin
      enc_valid = (enc_sent < num_frames * INFO_BEATS) && (tokens >= PACE_COST);
      if (enc_valid) begin
        enc_data = info_beats[enc_sent];
        enc_keep = info_keep[enc_sent];
        enc_last = (enc_sent % INFO_BEATS == INFO_BEATS - 1);
      end
    end
  endtask

  task automatic check_outputs();
    if (llr_valid && !llr_ready && llr_sent > 0) llr_low++;
    if (enc_valid && !enc_ready && enc_sent > 0) enc_low++;
    if (!cw_valid && cw_seen > 0 && cw_seen < num_frames * CW_BEATS) cw_idle++;

    if (out_valid) begin
      int frame;
      int beat;
      logic [INFO_W-1:0] keep_bits;
      frame = out_seen / INFO_BEATS;
      beat = out_seen % INFO_BEATS;
      last_progress = cycle;
      for (int i = 0; i < INFO_W; i++) keep_bits[i] = out_keep[i/8];
      if (frame >= num_frames) begin
        report("egress beat past the last frame");
      end else if (out_keep != info_keep[out_seen] || out_last != (beat == INFO_BEATS - 1)
                   || ((out_data ^ info_beats[out_seen]) & keep_bits) != '0) begin
        report($sformatf("egress frame %0d beat %0d differs", frame, beat));
      end
      if (out_last) begin
        if (out_first_last < 0) out_first_last = cycle;
        out_last_last = cycle;
      end
      out_seen++;
    end

    if (cw_valid) begin
      int frame;
      int beat;
      frame = cw_seen / CW_BEATS;
      beat = cw_seen % CW_BEATS;
      last_progress = cycle;
      if (frame >= num_frames) begin
        report("coded beat past the last frame");
      end else if (cw_data != cw_beats[cw_seen] || cw_keep != '1
                   || cw_last != (beat == CW_BEATS - 1) || cw_user != TUSER_CW_W'(1 << ENTRY_W)) begin
        report($sformatf("coded frame %0d beat %0d differs", frame, beat));
      end
      if (cw_last) begin
        if (cw_first_last < 0) cw_first_last = cycle;
        cw_last_last = cycle;
      end
      cw_seen++;
    end
  endtask

  // MAIN
  string path;

  initial begin
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors");
    read_vectors(path);
    $display("trx duplex Z=%0d: %0d frames each way at rate 3/4", Z, num_frames);

    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    paddr = '0;
    pwdata = '0;
    llr_valid = 1'b0;
    llr_data = '0;
    llr_last = 1'b0;
    enc_valid = 1'b0;
    enc_data = '0;
    enc_keep = '0;
    enc_last = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    foreach (write_addr[i]) apb_write(write_addr[i], write_data[i]);
    repeat (8) @(posedge clk);

    llr_sent = 0;
    enc_sent = 0;
    out_seen = 0;
    cw_seen = 0;
    tokens = PACE_COST;
    llr_low = 0;
    enc_low = 0;
    cw_idle = 0;
    out_first_last = -1;
    out_last_last = -1;
    cw_first_last = -1;
    cw_last_last = -1;
    last_progress = 0;
    #1;
    drive_sources(1'b0, 1'b0);

    forever begin
      bit llr_taken;
      bit enc_taken;
      @(negedge clk);
      cycle++;
      llr_taken = llr_valid && llr_ready;
      enc_taken = enc_valid && enc_ready;
      check_outputs();
      @(posedge clk);
      #1;
      drive_sources(llr_taken, enc_taken);
      if (out_seen == num_frames * INFO_BEATS && cw_seen == num_frames * CW_BEATS) break;
      if (cycle - last_progress > WATCHDOG) begin
        report($sformatf("no progress: %0d egress and %0d coded beats", out_seen, cw_seen));
        break;
      end
    end

    $display("  LLR port: TREADY low with TVALID high after the first beat: %0d cycles", llr_low);
    $display("  encoder input: TREADY low with TVALID high after the first beat: %0d cycles",
             enc_low);
    $display("  encoder output: idle cycles between the first and last coded beat: %0d", cw_idle);
    if (num_frames > 1) begin
      $display("  egress %0.2f and encoder %0.2f cycles a frame, first to last TLAST",
               real'(out_last_last - out_first_last) / real'(num_frames - 1),
               real'(cw_last_last - cw_first_last) / real'(num_frames - 1));
    end
    if (llr_low != 0) report("LLR port stalled");
    if (enc_low != 0) report("encoder input stalled");
    if (cw_idle != 0) report("encoder output idled");
    $display("RESULT %s (%0d errors)", (errors == 0) ? "PASS" : "FAIL", errors);
    $finish;
  end

endmodule
