// APB4 register block: control, MCS map shadows, interrupt causes and status.
module btn_csr
  import btn_pkg::*;
#(
    parameter int Z = 64,
    parameter int BUILD = BUILD_TRX,
    parameter bit HARQ = 1'b0,
    parameter int NUM_CORES = 8,
    parameter int SLOTS = 4,
    parameter int NUM_CODES = 8,
    parameter int ROB_DEPTH = 72,
    parameter int LBUF_OCC_W = 5,
    parameter int ROB_OCC_W = 7
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [          31:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic                  o_pready,
    output logic [          31:0] o_prdata,
    output logic                  o_pslverr,
    output logic                  o_irq,

    // CODE TABLE REGISTERS
    output logic                  o_ct_req,
    output logic                  o_ct_write,
    output logic [APB_ADDR_W-1:0] o_ct_addr,
    output logic [          31:0] o_ct_wdata,
    input  logic                  i_ct_ack,
    input  logic [          31:0] i_ct_rdata,
    input  logic                  i_ct_err,

    // MCS MAPS
    output mcs_map_t [NUM_STREAMS-1:0] o_map_shadow,
    input  logic     [NUM_STREAMS-1:0] i_commit_pending,
    input  logic     [NUM_STREAMS-1:0] i_commit_landed,

    // INGRESS CONTROL AND EVENTS
    output logic                   o_early_term,
    output logic [NUM_STREAMS-1:0] o_abort,
    output logic [NUM_STREAMS-1:0] o_abort_next,
    input  logic [NUM_STREAMS-1:0] i_hdr_err,
    input  logic [NUM_STREAMS-1:0] i_len_err,

    // HARQ PROCESSES
    output logic [HARQ_PROCS-1:0] o_harq_flush,
    input  logic [HARQ_PROCS-1:0] i_harq_valid,
    input  logic                  i_harq_miss,

    // CORES AND BUFFERS
    output logic [  NUM_CORES-1:0]                 o_core_park,
    input  logic [  NUM_CORES-1:0]                 i_core_busy,
    input  logic [NUM_STREAMS-1:0][LBUF_OCC_W-1:0] i_lbuf_occupancy,
    input  logic [ LBUF_OCC_W-1:0]                 i_lbuf_peak,
    input  logic [  ROB_OCC_W-1:0]                 i_rob_occupancy,
    input  logic [  ROB_OCC_W-1:0]                 i_rob_peak,

    // GOVERNOR AND DISPATCH POLICY
    output gov_cfg_t  [NUM_STREAMS-1:0]             o_gov_cfg,
    input  logic      [NUM_STREAMS-1:0][ITER_W-1:0] i_gov_limit,
    output disp_cfg_t                               o_disp_cfg,

    // STATISTICS
    output logic                                       o_stat_snapshot,
    output logic [   NUM_STREAMS-1:0][ WIN_LOG2_W-1:0] o_win_log2n,
    output logic                                       o_win_restart,
    input  logic [   NUM_STREAMS-1:0][ WIN_MEAN_W-1:0] i_win_mean,
    input  logic [   NUM_STREAMS-1:0][WIN_COUNT_W-1:0] i_win_count,
    input  logic [   NUM_STREAMS-1:0]                  i_win_done,
    output logic                                       o_st_req,
    output logic                                       o_st_stream,
    output logic [       ENTRY_W-1:0]                  o_st_entry,
    output logic [STAT_COUNTER_W-1:0]                  o_st_counter,
    input  logic                                       i_st_ack,
    input  logic [        STAT_W-1:0]                  i_st_rdata
);

  localparam int MCS_W = $bits(mcs_entry_t);
  localparam int SHORTEN_ALIGN_W = 3;  // SHORTEN is a multiple of 8
  localparam int MAX_SHORTEN = max_shorten(Z);
  localparam int MAX_THRESHOLD = BUF_SLOTS;
  localparam int MAX_RSV_LBUF = BUF_SLOTS / 2;
  localparam int MAX_RSV_CORE = NUM_CORES * SLOTS / 2;
  localparam int MAX_RSV_ROB = ROB_DEPTH / 2;

  // Address fields
  localparam int PAIR_STREAM_BIT = 2;  // GOV_THR and GOV_LIM pairs
  localparam int WIN_MEAN_STREAM_BIT = 4;
  localparam int MCS_STREAM_BIT = $clog2(REG_MCS_STREAM_STRIDE);
  localparam int MCS_ENTRY_LSB = $clog2(REG_MCS_ENTRY_STRIDE);
  localparam int STAT_STREAM_BIT = $clog2(REG_STAT_STREAM_STRIDE);
  localparam int STAT_ENTRY_LSB = $clog2(REG_STAT_ENTRY_STRIDE);
  localparam int STAT_COUNTER_LSB = $clog2(REG_STAT_COUNTER_STRIDE);
  localparam int ID_BUILD = HARQ ? BUILD_FH : BUILD;
  localparam int IRQ_BITS = HARQ ? IRQ_FH_W : IRQ_W;
  localparam logic [31:0] ID_VALUE = (32'(SLOTS) << ID_SLOTS_LSB)
                                   | (32'(NUM_CORES) << ID_CORES_LSB)
                                   | (32'(Z) << ID_Z_LSB)
                                   | (32'(ID_BUILD) << ID_BUILD_LSB)
                                   | (32'(ID_MAGIC) << ID_MAGIC_LSB);
  localparam logic [31:0] VERSION_VALUE = (32'(VERSION_MAJOR) << VERSION_MAJOR_LSB)
                                        | (32'(VERSION_MINOR) << VERSION_MINOR_LSB);
  localparam logic [31:0] CTRL_WRITABLE = 32'd1 << CTRL_ET_EN_BIT;
  localparam logic [31:0] STREAM_WRITABLE = (32'd1 << NUM_STREAMS) - 32'd1;
  localparam logic [31:0] IRQ_WRITABLE = (32'd1 << IRQ_BITS) - 32'd1;
  localparam logic [31:0] PARK_WRITABLE = ((32'd1 << NUM_CORES) - 32'd1) << CORE_PARK_LSB;
  localparam logic [31:0] MCS_WRITABLE = (32'd1 << MCS_W) - 32'd1;
  localparam logic [31:0] THR_WRITABLE = 32'h1F1F_1F1F;
  localparam logic [31:0] LIM_WRITABLE = 32'h000F_FFFF;
  localparam logic [31:0] WEIGHT_WRITABLE = 32'h0000_0F0F;
  localparam logic [31:0] RSV_LBUF_WRITABLE = 32'h0000_1F1F;
  localparam logic [31:0] RSV_CORE_WRITABLE = 32'h0000_3F3F;
  localparam logic [31:0] RSV_ROB_WRITABLE = 32'h0000_7F7F;
  localparam logic [31:0] SNAP_WRITABLE = 32'd1 << STAT_SNAP_TAKE_BIT;
  localparam logic [31:0] WIN_CFG_WRITABLE = 32'h0000_0F0F;
  localparam logic [31:0] FLUSH_WRITABLE = (32'd1 << HARQ_PROCS) - 32'd1;

  // Address windows
  localparam logic [15:0] CODE_WINDOW_MASK = 16'hFE00;
  localparam logic [15:0] MCS_WINDOW_MASK = 16'hFF80;
  localparam logic [15:0] CT_DATA_WINDOW_MASK = 16'h8000;
  localparam logic [15:0] STAT_WINDOW_MASK = 16'hF800;

  // PPROT is ignored
  logic unused_pprot;

  assign unused_pprot = ^i_pprot;

  // ADDRESS DECODE
  logic sel_id;
  logic sel_ctrl;
  logic sel_abort;
  logic sel_irq_status;
  logic sel_irq_enable;
  logic sel_park;
  logic sel_shadow;
  logic sel_gov_thr;
  logic sel_gov_lim;
  logic sel_weight;
  logic sel_rsv_lbuf;
  logic sel_rsv_core;
  logic sel_rsv_rob;
  logic sel_snap;
  logic sel_win_cfg;
  logic sel_stat;
  logic sel_stat_harq;
  logic sel_flush;
  logic sel_harq_valid;
  logic [HARQ_PROCS-1:0] harq_valid;  // HARQ_VALID read value, 0 without HARQ
  logic sel_ct;
  logic sel_read_only;
  logic mapped;
  logic local_err;
  logic ct_forward;
  logic st_forward;
  logic shadow_stream;
  // VALID, BANK and PUNCT of a shadow write take any value
  /* verilator lint_off UNUSEDSIGNAL */
  mcs_entry_t shadow_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic shadow_err;
  logic reserved_err;
  logic range_err;
  logic [NUM_STREAMS-1:0] pending;

  assign sel_id = (i_paddr == REG_ID);
  assign sel_ctrl = (i_paddr == REG_CTRL);
  assign sel_abort = (i_paddr == REG_ING_ABORT);
  assign sel_irq_status = (i_paddr == REG_IRQ_STATUS);
  assign sel_irq_enable = (i_paddr == REG_IRQ_ENABLE);
  assign sel_park = (i_paddr == REG_CORE_PARK);
  assign sel_shadow = ((i_paddr & MCS_WINDOW_MASK) == REG_MCS_SHADOW_BASE);
  assign sel_gov_thr = (i_paddr == REG_GOV_THR0) || (i_paddr == REG_GOV_THR1);
  assign sel_gov_lim = (i_paddr == REG_GOV_LIM0) || (i_paddr == REG_GOV_LIM1);
  assign sel_weight = (i_paddr == REG_DISP_WEIGHT);
  assign sel_rsv_lbuf = (i_paddr == REG_RSV_LBUF);
  assign sel_rsv_core = (i_paddr == REG_RSV_CORE);
  assign sel_rsv_rob = (i_paddr == REG_RSV_ROB);
  assign sel_snap = (i_paddr == REG_STAT_SNAP);
  assign sel_win_cfg = (i_paddr == REG_WIN_CFG);

  // HARQ registers and the HARQ counters of stream 0
  if (HARQ) begin : g_harq_decode
    assign sel_flush = (i_paddr == REG_HARQ_FLUSH);
    assign sel_harq_valid = (i_paddr == REG_HARQ_VALID);
    assign harq_valid = i_harq_valid;
    assign sel_stat_harq = (i_paddr[STAT_STREAM_BIT] == 1'(HARQ_STREAM))
        && (32'(i_paddr[STAT_COUNTER_LSB+:STAT_COUNTER_W]) < STAT_FH_COUNTERS);
  end else begin : g_no_harq_decode
    logic [HARQ_PROCS-1:0] unused_valid;

    assign unused_valid = i_harq_valid;
    assign sel_flush = 1'b0;
    assign sel_harq_valid = 1'b0;
    assign harq_valid = '0;
    assign sel_stat_harq = 1'b0;
  end

  assign sel_stat = ((i_paddr & STAT_WINDOW_MASK) == REG_STAT_BASE)
      && ((32'(i_paddr[STAT_COUNTER_LSB+:STAT_COUNTER_W]) < STAT_COUNTERS) || sel_stat_harq);
  assign sel_read_only  = sel_id || (i_paddr == REG_VERSION) || sel_harq_valid
                       || (i_paddr == REG_HDR_DROP0) || (i_paddr == REG_HDR_DROP1)
                       || (i_paddr == REG_LEN_ERR0) || (i_paddr == REG_LEN_ERR1)
                       || (i_paddr == REG_CORE_STS) || (i_paddr == REG_LBUF_OCC)
                       || (i_paddr == REG_ROB_OCC) || (i_paddr == REG_GOV_STS)
                       || (i_paddr == REG_WIN_MEAN0) || (i_paddr == REG_WIN_MEAN1) || sel_stat;
  assign sel_ct         = (i_paddr == REG_CT_WSEL) || (i_paddr == REG_COMMIT)
                       || (i_paddr == REG_COMMIT_STS)
                       || ((i_paddr & CODE_WINDOW_MASK) == REG_CODE_BASE)
                       || ((i_paddr & MCS_WINDOW_MASK) == REG_MCS_ACTIVE_BASE)
                       || ((i_paddr & CT_DATA_WINDOW_MASK) == REG_CT_DATA_BASE);
  assign mapped         = (i_paddr[1:0] == 2'b00)
                       && (sel_ctrl || sel_abort || sel_irq_status || sel_irq_enable
                           || sel_park || sel_shadow || sel_read_only || sel_ct
                           || sel_gov_thr || sel_gov_lim || sel_weight || sel_rsv_lbuf
                           || sel_rsv_core || sel_rsv_rob || sel_snap || sel_win_cfg
                           || sel_flush);

  assign shadow_stream = i_paddr[MCS_STREAM_BIT];
  assign shadow_wdata = i_pwdata[MCS_W-1:0];

  always_comb begin
    reserved_err = 1'b0;
    if (sel_ctrl) reserved_err = |(i_pwdata & ~CTRL_WRITABLE);
    if (sel_abort) reserved_err = |(i_pwdata & ~STREAM_WRITABLE);
    if (sel_irq_status || sel_irq_enable) reserved_err = |(i_pwdata & ~IRQ_WRITABLE);
    if (sel_park) reserved_err = |(i_pwdata & ~PARK_WRITABLE);
    if (sel_shadow) reserved_err = |(i_pwdata & ~MCS_WRITABLE);
    if (sel_gov_thr) reserved_err = |(i_pwdata & ~THR_WRITABLE);
    if (sel_gov_lim) reserved_err = |(i_pwdata & ~LIM_WRITABLE);
    if (sel_weight) reserved_err = |(i_pwdata & ~WEIGHT_WRITABLE);
    if (sel_rsv_lbuf) reserved_err = |(i_pwdata & ~RSV_LBUF_WRITABLE);
    if (sel_rsv_core) reserved_err = |(i_pwdata & ~RSV_CORE_WRITABLE);
    if (sel_rsv_rob) reserved_err = |(i_pwdata & ~RSV_ROB_WRITABLE);
    if (sel_snap) reserved_err = |(i_pwdata & ~SNAP_WRITABLE);
    if (sel_win_cfg) reserved_err = |(i_pwdata & ~WIN_CFG_WRITABLE);
    reserved_err = reserved_err || (sel_flush && |(i_pwdata & ~FLUSH_WRITABLE));
  end

  // Field ranges of the policy and window registers
  always_comb begin
    range_err = 1'b0;
    for (int step = 0; step < GOV_STEPS; step++) begin
      if (sel_gov_thr && (32'(i_pwdata[BYTE_LANE_W*step+:BUF_OCC_W]) > MAX_THRESHOLD)) begin
        range_err = 1'b1;
      end
      if (sel_gov_lim && (32'(i_pwdata[GOV_LIM_LANE_W*step+:ITER_W]) > MAX_ITER)) begin
        range_err = 1'b1;
      end
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (sel_weight && (i_pwdata[BYTE_LANE_W*s+:WEIGHT_W] == '0)) begin
        range_err = 1'b1;
      end
      if (sel_rsv_lbuf && (32'(i_pwdata[BYTE_LANE_W*s+:BUF_OCC_W]) > MAX_RSV_LBUF)) begin
        range_err = 1'b1;
      end
      if (sel_rsv_core && (32'(i_pwdata[BYTE_LANE_W*s+:RSV_CORE_W]) > MAX_RSV_CORE)) begin
        range_err = 1'b1;
      end
      if (sel_rsv_rob && (32'(i_pwdata[BYTE_LANE_W*s+:RSV_ROB_W]) > MAX_RSV_ROB)) begin
        range_err = 1'b1;
      end
      if (sel_win_cfg && (32'(i_pwdata[BYTE_LANE_W*s+:WIN_LOG2_W]) > WIN_LOG2_MAX)) begin
        range_err = 1'b1;
      end
    end
  end

  // A transfer whose setup phase falls in reset is checked against the state
  // after reset, where no commit is pending.
  assign pending = i_commit_pending & {NUM_STREAMS{i_rst_n}};

  // Field checks apply to valid entries only, so writing 0 clears an entry
  assign shadow_err = sel_shadow
      && (pending[shadow_stream]
          || (shadow_wdata.valid
              && ((shadow_wdata.shorten[SHORTEN_ALIGN_W-1:0] != '0)
                  || (32'(shadow_wdata.shorten) > MAX_SHORTEN)
                  || (shadow_wdata.max_iter == '0)
                  || (32'(shadow_wdata.max_iter) > MAX_ITER)
                  || (32'(shadow_wdata.code) >= NUM_CODES))));

  // The code table checks its own registers. Strobes are not forwarded, so a
  // partial write to one of them is refused here.
  assign local_err  = !mapped
                   || (i_pwrite && ((i_pstrb != 4'hF) || sel_read_only || reserved_err
                                    || range_err || shadow_err));
  assign ct_forward = mapped && sel_ct && !local_err;
  assign st_forward = mapped && sel_stat && !local_err;

  // REGISTERS
  logic                                           ctrl_et_r;
  logic      [   IRQ_BITS-1:0]                    irq_status_r;
  logic      [   IRQ_BITS-1:0]                    irq_enable_r;
  logic      [NUM_STREAMS-1:0][ERROR_COUNT_W-1:0] hdr_drop_r;
  logic      [NUM_STREAMS-1:0][ERROR_COUNT_W-1:0] len_err_r;
  logic      [  NUM_CORES-1:0]                    park_r;
  mcs_map_t  [NUM_STREAMS-1:0]                    shadow_r;
  gov_cfg_t  [NUM_STREAMS-1:0]                    gov_cfg_r;
  disp_cfg_t                                      disp_cfg_r;
  logic      [NUM_STREAMS-1:0][   WIN_LOG2_W-1:0] win_log2n_r;

  // READ DATA
  // Reads of the local registers, by address, for the setup cycle and for a
  // transfer taken in reset.
  function automatic logic [31:0] read_value(input logic [APB_ADDR_W-1:0] addr);
    logic [31:0] value = '0;
    case (addr)
      REG_ID:         value = ID_VALUE;
      REG_VERSION:    value = VERSION_VALUE;
      REG_CTRL:       value[CTRL_ET_EN_BIT] = ctrl_et_r;
      REG_IRQ_STATUS: value = 32'(irq_status_r);
      REG_IRQ_ENABLE: value = 32'(irq_enable_r);
      REG_HDR_DROP0:  value = hdr_drop_r[0];
      REG_HDR_DROP1:  value = hdr_drop_r[1];
      REG_LEN_ERR0:   value = len_err_r[0];
      REG_LEN_ERR1:   value = len_err_r[1];
      REG_CORE_PARK:  value[CORE_PARK_LSB+:NUM_CORES] = park_r;
      REG_CORE_STS: begin
        value[CORE_STS_PARKED_LSB+:NUM_CORES] = park_r & ~i_core_busy;
        value[CORE_STS_BUSY_LSB+:NUM_CORES]   = i_core_busy;
      end
      REG_LBUF_OCC: begin
        value[0+:LBUF_OCC_W] = i_lbuf_occupancy[0];
        value[BYTE_LANE_W+:LBUF_OCC_W] = i_lbuf_occupancy[1];
        value[LBUF_OCC_PEAK_LSB+:LBUF_OCC_W] = i_lbuf_peak;
      end
      REG_ROB_OCC: begin
        value[ROB_OCC_USED_LSB+:ROB_OCC_W] = i_rob_occupancy;
        value[ROB_OCC_PEAK_LSB+:ROB_OCC_W] = i_rob_peak;
      end
      REG_GOV_THR0, REG_GOV_THR1: begin
        for (int step = 0; step < GOV_STEPS; step++) begin
          value[BYTE_LANE_W*step+:BUF_OCC_W] = gov_cfg_r[addr[PAIR_STREAM_BIT]].threshold[step];
        end
      end
      REG_GOV_LIM0, REG_GOV_LIM1: begin
        for (int step = 0; step < GOV_STEPS; step++) begin
          value[GOV_LIM_LANE_W*step+:ITER_W] = gov_cfg_r[addr[PAIR_STREAM_BIT]].limit[step];
        end
        value[GOV_LIM_HYST_LSB+:HYST_W] = gov_cfg_r[addr[PAIR_STREAM_BIT]].hyst;
      end
      REG_GOV_STS: begin
        for (int s = 0; s < NUM_STREAMS; s++) begin
          value[BYTE_LANE_W*s+:ITER_W] = i_gov_limit[s];
        end
      end
      REG_DISP_WEIGHT: begin
        for (int s = 0; s < NUM_STREAMS; s++) begin
          value[BYTE_LANE_W*s+:WEIGHT_W] = disp_cfg_r.weight[s];
        end
      end
      REG_RSV_LBUF: begin
        for (int s = 0; s < NUM_STREAMS; s++) begin
          value[BYTE_LANE_W*s+:BUF_OCC_W] = disp_cfg_r.rsv_lbuf[s];
        end
      end
      REG_RSV_CORE: begin
        for (int s = 0; s < NUM_STREAMS; s++) begin
          value[BYTE_LANE_W*s+:RSV_CORE_W] = disp_cfg_r.rsv_core[s];
        end
      end
      REG_RSV_ROB: begin
        for (int s = 0; s < NUM_STREAMS; s++) begin
          value[BYTE_LANE_W*s+:RSV_ROB_W] = disp_cfg_r.rsv_rob[s];
        end
      end
      REG_WIN_CFG: begin
        for (int s = 0; s < NUM_STREAMS; s++) begin
          value[BYTE_LANE_W*s+:WIN_LOG2_W] = win_log2n_r[s];
        end
      end
      REG_WIN_MEAN0, REG_WIN_MEAN1: begin
        value[WIN_MEAN_LSB+:WIN_MEAN_W] = i_win_mean[addr[WIN_MEAN_STREAM_BIT]];
        value[WIN_MEAN_WINDOWS_LSB+:WIN_COUNT_W] = i_win_count[addr[WIN_MEAN_STREAM_BIT]];
      end
      default: begin
        value[HARQ_PROCS-1:0] = harq_valid & {HARQ_PROCS{addr == REG_HARQ_VALID}};
        if ((addr & MCS_WINDOW_MASK) == REG_MCS_SHADOW_BASE) begin
          value = 32'(shadow_r[addr[MCS_STREAM_BIT]][addr[MCS_ENTRY_LSB+:ENTRY_W]]);
        end
      end
    endcase
    return value;
  endfunction

  // TRANSFER SEQUENCE
  // A transfer is taken in its setup cycle and answered in the next, or when
  // the code table or the statistics acknowledge. A local transfer selected in
  // the last reset cycle is answered in the first cycle after reset, with the
  // read taken from the registers in that cycle, which hold their reset values.
  // A code-table access or STAT read selected in the last reset cycle raises
  // its request in the first cycle after reset, so it keeps its wait states.
  // Only a transfer in its setup cycle is taken in reset. An access phase
  // that reset cut short is dropped.
  logic                  take;
  logic                  ct_ack;
  logic                  st_ack;
  logic                  pready_r;
  logic                  pslverr_r;
  logic [          31:0] prdata_r;
  logic                  ct_req_r;
  logic                  st_req_r;
  logic                  reset_setup;
  logic                  reset_take;
  logic                  reset_take_r;
  logic                  write_r;
  logic [APB_ADDR_W-1:0] addr_r;
  logic [          31:0] wdata_r;
  logic                  local_write_r;

  assign reset_setup = i_psel && !i_penable;
  assign take       = i_psel && !pready_r && !ct_req_r && !st_req_r;
  assign reset_take = reset_setup && !ct_forward && !st_forward;
  assign ct_ack     = ct_req_r && i_ct_ack;
  assign st_ack     = st_req_r && i_st_ack;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r      <= reset_take;
      pslverr_r     <= reset_take && local_err;
      prdata_r      <= '0;
      ct_req_r      <= reset_setup && ct_forward;
      st_req_r      <= reset_setup && st_forward;
      reset_take_r  <= reset_take;
      local_write_r <= reset_take && i_pwrite && !local_err;
    end else begin
      pready_r      <= 1'b0;
      pslverr_r     <= 1'b0;
      reset_take_r  <= 1'b0;
      local_write_r <= 1'b0;
      if (take) begin
        if (ct_forward) begin
          ct_req_r <= 1'b1;
        end else if (st_forward) begin
          st_req_r <= 1'b1;
        end else begin
          pready_r      <= 1'b1;
          pslverr_r     <= local_err;
          prdata_r      <= local_err ? '0 : read_value(i_paddr);
          local_write_r <= i_pwrite && !local_err;
        end
      end
      if (ct_ack) begin
        ct_req_r <= 1'b0;
      end
      if (st_ack) begin
        st_req_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take || !i_rst_n) begin
      write_r <= i_pwrite;
      addr_r  <= i_paddr;
      wdata_r <= i_pwdata;
    end
  end

  // The code table and the statistics acknowledge in the completion cycle
  // from their own flops, so their writes and the APB transfer end together.
  // PREADY is also gated by the reset input to be low in every reset cycle.
  always_comb begin
    if (ct_ack) begin
      o_prdata = i_ct_err ? '0 : i_ct_rdata;
    end else if (st_ack) begin
      o_prdata = i_st_rdata;
    end else if (reset_take_r) begin
      o_prdata = pslverr_r ? '0 : read_value(addr_r);
    end else begin
      o_prdata = prdata_r;
    end
  end

  assign o_pready     = (pready_r || ct_ack || st_ack) && i_rst_n;
  assign o_pslverr    = ct_ack ? i_ct_err : pslverr_r;
  assign o_ct_req     = ct_req_r;
  assign o_ct_write   = write_r;
  assign o_ct_addr    = addr_r;
  assign o_ct_wdata   = wdata_r;
  assign o_st_req     = st_req_r;
  assign o_st_stream  = addr_r[STAT_STREAM_BIT];
  assign o_st_entry   = addr_r[STAT_ENTRY_LSB+:ENTRY_W];
  assign o_st_counter = addr_r[STAT_COUNTER_LSB+:STAT_COUNTER_W];

  // The ingress needs an abort one cycle ahead to hold its registered TREADY
  // low in the access cycle, so this decode comes straight from the pins. A
  // refused write must not stall a port, which would add a BACKPRESSURE cycle.
  logic abort_ok;

  assign abort_ok = i_psel && !i_penable && i_pwrite && sel_abort && !local_err;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_abort_next
    assign o_abort_next[s] = abort_ok && i_pwdata[s];
  end

  // LOCAL WRITES
  // Writes take effect in the response cycle, from the captured transfer.
  logic               wr_ctrl;
  logic               wr_abort;
  logic               wr_irq_status;
  logic               wr_irq_enable;
  logic               wr_park;
  logic               wr_shadow;
  logic               wr_gov_thr;
  logic               wr_gov_lim;
  logic               wr_weight;
  logic               wr_rsv_lbuf;
  logic               wr_rsv_core;
  logic               wr_rsv_rob;
  logic               wr_snap;
  logic               wr_win_cfg;
  logic               wr_stream;
  logic [ENTRY_W-1:0] wr_entry;

  assign wr_ctrl       = local_write_r && (addr_r == REG_CTRL);
  assign wr_abort      = local_write_r && (addr_r == REG_ING_ABORT);
  assign wr_irq_status = local_write_r && (addr_r == REG_IRQ_STATUS);
  assign wr_irq_enable = local_write_r && (addr_r == REG_IRQ_ENABLE);
  assign wr_park       = local_write_r && (addr_r == REG_CORE_PARK);
  assign wr_shadow     = local_write_r && ((addr_r & MCS_WINDOW_MASK) == REG_MCS_SHADOW_BASE);
  assign wr_gov_thr    = local_write_r && ((addr_r == REG_GOV_THR0) || (addr_r == REG_GOV_THR1));
  assign wr_gov_lim    = local_write_r && ((addr_r == REG_GOV_LIM0) || (addr_r == REG_GOV_LIM1));
  assign wr_weight     = local_write_r && (addr_r == REG_DISP_WEIGHT);
  assign wr_rsv_lbuf   = local_write_r && (addr_r == REG_RSV_LBUF);
  assign wr_rsv_core   = local_write_r && (addr_r == REG_RSV_CORE);
  assign wr_rsv_rob    = local_write_r && (addr_r == REG_RSV_ROB);
  assign wr_snap       = local_write_r && (addr_r == REG_STAT_SNAP);
  assign wr_win_cfg    = local_write_r && (addr_r == REG_WIN_CFG);
  assign wr_stream     = addr_r[MCS_STREAM_BIT];
  assign wr_entry      = addr_r[MCS_ENTRY_LSB+:ENTRY_W];

  // CONTROL AND SHADOW MAPS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_et_r    <= 1'b0;
      irq_enable_r <= '0;
      park_r       <= '0;
      shadow_r     <= '0;
    end else begin
      if (wr_ctrl) begin
        ctrl_et_r <= wdata_r[CTRL_ET_EN_BIT];
      end
      if (wr_irq_enable) begin
        irq_enable_r <= wdata_r[IRQ_BITS-1:0];
      end
      if (wr_park) begin
        park_r <= wdata_r[CORE_PARK_LSB+:NUM_CORES];
      end
      if (wr_shadow) begin
        shadow_r[wr_stream][wr_entry] <= wdata_r[MCS_W-1:0];
      end
    end
  end

  assign o_early_term = ctrl_et_r;
  // The abort closes the frame in the write's own cycle, while the ingress
  // holds TREADY low on the look-ahead above.
  assign o_abort      = wr_abort ? wdata_r[NUM_STREAMS-1:0] : '0;
  assign o_core_park  = park_r;
  assign o_map_shadow = shadow_r;

  // GOVERNOR, DISPATCH AND WINDOW SETTINGS
  logic win_restart_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gov_cfg_r     <= {NUM_STREAMS{GOV_CFG_RESET}};
      disp_cfg_r    <= DISP_CFG_RESET;
      win_log2n_r   <= {NUM_STREAMS{WIN_LOG2_W'(WIN_LOG2_RESET)}};
      win_restart_r <= 1'b0;
    end else begin
      win_restart_r <= wr_win_cfg;
      for (int step = 0; step < GOV_STEPS; step++) begin
        if (wr_gov_thr) begin
          gov_cfg_r[addr_r[PAIR_STREAM_BIT]].threshold[step] <=
              wdata_r[BYTE_LANE_W*step+:BUF_OCC_W];
        end
        if (wr_gov_lim) begin
          gov_cfg_r[addr_r[PAIR_STREAM_BIT]].limit[step] <= wdata_r[GOV_LIM_LANE_W*step+:ITER_W];
        end
      end
      if (wr_gov_lim) begin
        gov_cfg_r[addr_r[PAIR_STREAM_BIT]].hyst <= wdata_r[GOV_LIM_HYST_LSB+:HYST_W];
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (wr_weight) begin
          disp_cfg_r.weight[s] <= wdata_r[BYTE_LANE_W*s+:WEIGHT_W];
        end
        if (wr_rsv_lbuf) begin
          disp_cfg_r.rsv_lbuf[s] <= wdata_r[BYTE_LANE_W*s+:BUF_OCC_W];
        end
        if (wr_rsv_core) begin
          disp_cfg_r.rsv_core[s] <= wdata_r[BYTE_LANE_W*s+:RSV_CORE_W];
        end
        if (wr_rsv_rob) begin
          disp_cfg_r.rsv_rob[s] <= wdata_r[BYTE_LANE_W*s+:RSV_ROB_W];
        end
        if (wr_win_cfg) begin
          win_log2n_r[s] <= wdata_r[BYTE_LANE_W*s+:WIN_LOG2_W];
        end
      end
    end
  end

  assign o_gov_cfg       = gov_cfg_r;
  assign o_disp_cfg      = disp_cfg_r;
  assign o_win_log2n     = win_log2n_r;
  assign o_win_restart   = win_restart_r;
  assign o_stat_snapshot = wr_snap && wdata_r[STAT_SNAP_TAKE_BIT];

  // HARQ FLUSH AND MISS
  // The flush clears the valid flags at the end of the write's access cycle.
  logic [IRQ_BITS-1:0] harq_event;

  if (HARQ) begin : g_harq_flush
    logic wr_flush;

    assign wr_flush     = local_write_r && (addr_r == REG_HARQ_FLUSH);
    assign o_harq_flush = wr_flush ? wdata_r[HARQ_PROCS-1:0] : '0;
    assign harq_event   = IRQ_BITS'(i_harq_miss) << IRQ_HARQ_MISS;
  end else begin : g_no_harq_flush
    logic unused_miss;

    assign unused_miss  = i_harq_miss;
    assign o_harq_flush = '0;
    assign harq_event   = '0;
  end

  // INTERRUPT CAUSES
  // A cause that arrives in the cycle of its W1C write stays set.
  logic [IRQ_BITS-1:0] irq_events;
  logic [IRQ_BITS-1:0] irq_clear;
  logic [IRQ_BITS-1:0] irq_status_nxt;
  logic                irq_r;

  always_comb begin
    irq_events               = '0;
    irq_events[IRQ_HDR_ERR0] = i_hdr_err[0];
    irq_events[IRQ_HDR_ERR1] = i_hdr_err[1];
    irq_events[IRQ_LEN_ERR0] = i_len_err[0];
    irq_events[IRQ_LEN_ERR1] = i_len_err[1];
    irq_events[IRQ_COMMIT0]  = i_commit_landed[0];
    irq_events[IRQ_COMMIT1]  = i_commit_landed[1];
    irq_events[IRQ_WIN0]     = i_win_done[0];
    irq_events[IRQ_WIN1]     = i_win_done[1];
    irq_events               = irq_events | harq_event;
    irq_clear      = wr_irq_status ? wdata_r[IRQ_BITS-1:0] : '0;
    irq_status_nxt = (irq_status_r & ~irq_clear) | irq_events;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_r        <= |(irq_status_nxt & (wr_irq_enable ? wdata_r[IRQ_BITS-1:0] : irq_enable_r));
    end
  end

  assign o_irq = irq_r;

  // ERROR COUNTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_drop_r <= '0;
      len_err_r  <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        hdr_drop_r[s] <= hdr_drop_r[s] + ERROR_COUNT_W'(i_hdr_err[s]);
        len_err_r[s]  <= len_err_r[s] + ERROR_COUNT_W'(i_len_err[s]);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (NUM_CORES > BYTE_LANE_W || LBUF_OCC_W > BYTE_LANE_W
      || ROB_OCC_W > BYTE_LANE_W) begin : g_size_check
    $error("btn_csr: a status field is wider than its byte lane");
  end

  a_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable);
  a_error_with_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);
  a_ready_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !o_pready);
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready);
  a_access_follows_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && !i_penable |=> i_psel && i_penable);
  a_access_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && i_penable && !o_pready
      |=> i_psel && i_penable && $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pwdata
  ) && $stable(
      i_pstrb
  ));
  a_ct_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ct_req && !i_ct_ack
      |=> o_ct_req && $stable(
      o_ct_write
  ) && $stable(
      o_ct_addr
  ) && $stable(
      o_ct_wdata
  ));
  a_ct_ack_has_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ct_ack |-> o_ct_req);
  a_ct_req_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ct_req && i_ct_ack |=> !o_ct_req);
  a_ct_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ct_req |-> i_psel && i_penable);
  a_st_ack_has_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_st_ack |-> o_st_req);
  a_st_req_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_st_req && i_st_ack |=> !o_st_req);
  a_st_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_st_req |-> i_psel && i_penable);
  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_ct_req && o_st_req));
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(irq_status_r & irq_enable_r));
  a_flush_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_harq_flush != '0) |-> o_pready);
  a_shadow_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_shadow |-> !i_commit_pending[wr_stream]);
`endif

endmodule
