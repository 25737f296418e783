// APB4 register block: control, MCS map shadows, interrupt causes and status.
module btn_csr
  import btn_pkg::*;
#(
    parameter int Z = 64,
    parameter int BUILD = BUILD_TRX,
    parameter int NUM_CORES = 8,
    parameter int SLOTS = 4,
    parameter int NUM_CODES = 8,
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
    input  logic [NUM_STREAMS-1:0] i_hdr_err,
    input  logic [NUM_STREAMS-1:0] i_len_err,

    // CORES AND BUFFERS
    output logic [  NUM_CORES-1:0]                 o_core_park,
    input  logic [  NUM_CORES-1:0]                 i_core_busy,
    input  logic [NUM_STREAMS-1:0][LBUF_OCC_W-1:0] i_lbuf_occupancy,
    input  logic [ LBUF_OCC_W-1:0]                 i_lbuf_peak,
    input  logic [  ROB_OCC_W-1:0]                 i_rob_occupancy,
    input  logic [  ROB_OCC_W-1:0]                 i_rob_peak
);

  localparam int COUNT_W = 32;
  localparam int FIELD_W = 8;  // status fields sit on byte lanes
  localparam int MCS_W = $bits(mcs_entry_t);
  localparam int MCS_STREAM_BIT = 6;
  localparam int MCS_ENTRY_LSB = 2;
  localparam int SHORTEN_ALIGN_W = 3;  // SHORTEN is a multiple of 8
  localparam int MAX_SHORTEN = max_shorten(Z);

  // Register fields
  localparam int ID_BUILD_LSB = 8;
  localparam int ID_Z_LSB = 12;
  localparam int ID_CORES_LSB = 20;
  localparam int ID_SLOTS_LSB = 28;
  localparam int CORE_STS_BUSY_LSB = 16;
  localparam logic [31:0] ID_VALUE = (32'(SLOTS) << ID_SLOTS_LSB)
                                   | (32'(NUM_CORES) << ID_CORES_LSB)
                                   | (32'(Z) << ID_Z_LSB)
                                   | (32'(BUILD) << ID_BUILD_LSB)
                                   | 32'(ID_MAGIC);
  localparam logic [31:0] CTRL_WRITABLE = 32'h0000_0001;
  localparam logic [31:0] STREAM_WRITABLE = (32'd1 << NUM_STREAMS) - 32'd1;
  localparam logic [31:0] IRQ_WRITABLE = (32'd1 << IRQ_W) - 32'd1;
  localparam logic [31:0] PARK_WRITABLE = (32'd1 << NUM_CORES) - 32'd1;
  localparam logic [31:0] MCS_WRITABLE = (32'd1 << MCS_W) - 32'd1;

  // Address windows
  localparam logic [15:0] CODE_WINDOW_MASK = 16'hFE00;
  localparam logic [15:0] MCS_WINDOW_MASK = 16'hFF80;
  localparam logic [15:0] CT_DATA_WINDOW_MASK = 16'h8000;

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
  logic sel_ct;
  logic sel_read_only;
  logic mapped;
  logic local_err;
  logic ct_forward;
  logic shadow_stream;
  logic [ENTRY_W-1:0] shadow_entry;
  // VALID, BANK and PUNCT of a shadow write take any value
  /* verilator lint_off UNUSEDSIGNAL */
  mcs_entry_t shadow_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic shadow_err;
  logic reserved_err;

  assign sel_id = (i_paddr == REG_ID);
  assign sel_ctrl = (i_paddr == REG_CTRL);
  assign sel_abort = (i_paddr == REG_ING_ABORT);
  assign sel_irq_status = (i_paddr == REG_IRQ_STATUS);
  assign sel_irq_enable = (i_paddr == REG_IRQ_ENABLE);
  assign sel_park = (i_paddr == REG_CORE_PARK);
  assign sel_shadow = ((i_paddr & MCS_WINDOW_MASK) == REG_MCS_SHADOW_BASE);
  assign sel_read_only  = sel_id
                       || (i_paddr == REG_HDR_DROP0) || (i_paddr == REG_HDR_DROP1)
                       || (i_paddr == REG_LEN_ERR0) || (i_paddr == REG_LEN_ERR1)
                       || (i_paddr == REG_CORE_STS) || (i_paddr == REG_LBUF_OCC)
                       || (i_paddr == REG_ROB_OCC);
  assign sel_ct         = (i_paddr == REG_CT_WSEL) || (i_paddr == REG_COMMIT)
                       || (i_paddr == REG_COMMIT_STS)
                       || ((i_paddr & CODE_WINDOW_MASK) == REG_CODE_BASE)
                       || ((i_paddr & MCS_WINDOW_MASK) == REG_MCS_ACTIVE_BASE)
                       || ((i_paddr & CT_DATA_WINDOW_MASK) == REG_CT_DATA_BASE);
  assign mapped         = (i_paddr[1:0] == 2'b00)
                       && (sel_ctrl || sel_abort || sel_irq_status || sel_irq_enable
                           || sel_park || sel_shadow || sel_read_only || sel_ct);

  assign shadow_stream = i_paddr[MCS_STREAM_BIT];
  assign shadow_entry = i_paddr[MCS_ENTRY_LSB+:ENTRY_W];
  assign shadow_wdata = i_pwdata[MCS_W-1:0];

  always_comb begin
    reserved_err = 1'b0;
    if (sel_ctrl) reserved_err = |(i_pwdata & ~CTRL_WRITABLE);
    if (sel_abort) reserved_err = |(i_pwdata & ~STREAM_WRITABLE);
    if (sel_irq_status || sel_irq_enable) reserved_err = |(i_pwdata & ~IRQ_WRITABLE);
    if (sel_park) reserved_err = |(i_pwdata & ~PARK_WRITABLE);
    if (sel_shadow) reserved_err = |(i_pwdata & ~MCS_WRITABLE);
  end

  // Field checks apply to valid entries only, so writing 0 clears an entry
  assign shadow_err = sel_shadow
      && (i_commit_pending[shadow_stream]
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
                                    || shadow_err));
  assign ct_forward = mapped && sel_ct && !local_err;

  // LOCAL READ DATA
  logic     [           31:0]              read_data;
  logic                                    ctrl_et_r;
  logic     [      IRQ_W-1:0]              irq_status_r;
  logic     [      IRQ_W-1:0]              irq_enable_r;
  logic     [NUM_STREAMS-1:0][COUNT_W-1:0] hdr_drop_r;
  logic     [NUM_STREAMS-1:0][COUNT_W-1:0] len_err_r;
  logic     [  NUM_CORES-1:0]              park_r;
  mcs_map_t [NUM_STREAMS-1:0]              shadow_r;

  always_comb begin
    read_data = '0;
    case (i_paddr)
      REG_ID:         read_data = ID_VALUE;
      REG_CTRL:       read_data = 32'(ctrl_et_r);
      REG_IRQ_STATUS: read_data = 32'(irq_status_r);
      REG_IRQ_ENABLE: read_data = 32'(irq_enable_r);
      REG_HDR_DROP0:  read_data = hdr_drop_r[0];
      REG_HDR_DROP1:  read_data = hdr_drop_r[1];
      REG_LEN_ERR0:   read_data = len_err_r[0];
      REG_LEN_ERR1:   read_data = len_err_r[1];
      REG_CORE_PARK:  read_data = 32'(park_r);
      REG_CORE_STS: begin
        read_data[0+:NUM_CORES] = park_r & ~i_core_busy;
        read_data[CORE_STS_BUSY_LSB+:NUM_CORES] = i_core_busy;
      end
      REG_LBUF_OCC: begin
        read_data[0+:LBUF_OCC_W] = i_lbuf_occupancy[0];
        read_data[FIELD_W+:LBUF_OCC_W] = i_lbuf_occupancy[1];
        read_data[2*FIELD_W+:LBUF_OCC_W] = i_lbuf_peak;
      end
      REG_ROB_OCC: begin
        read_data[0+:ROB_OCC_W] = i_rob_occupancy;
        read_data[2*FIELD_W+:ROB_OCC_W] = i_rob_peak;
      end
      default: begin
        if (sel_shadow) begin
          read_data = 32'(shadow_r[shadow_stream][shadow_entry]);
        end
      end
    endcase
  end

  // TRANSFER SEQUENCE
  // A transfer is taken in its setup cycle and answered in the next, or when
  // the code table acknowledges. Taking any selected cycle without a response
  // pending also covers a transfer whose setup cycle fell inside reset.
  logic                  take;
  logic                  ct_ack;
  logic                  pready_r;
  logic                  pslverr_r;
  logic [          31:0] prdata_r;
  logic                  ct_req_r;
  logic                  write_r;
  logic [APB_ADDR_W-1:0] addr_r;
  logic [          31:0] wdata_r;
  logic                  local_write_r;

  assign take   = i_psel && !pready_r && !ct_req_r;
  assign ct_ack = ct_req_r && i_ct_ack;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r      <= 1'b0;
      pslverr_r     <= 1'b0;
      prdata_r      <= '0;
      ct_req_r      <= 1'b0;
      local_write_r <= 1'b0;
    end else begin
      pready_r      <= 1'b0;
      pslverr_r     <= 1'b0;
      local_write_r <= 1'b0;
      if (take) begin
        if (ct_forward) begin
          ct_req_r <= 1'b1;
        end else begin
          pready_r      <= 1'b1;
          pslverr_r     <= local_err;
          prdata_r      <= local_err ? '0 : read_data;
          local_write_r <= i_pwrite && !local_err;
        end
      end
      if (ct_ack) begin
        ct_req_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      write_r <= i_pwrite;
      addr_r  <= i_paddr;
      wdata_r <= i_pwdata;
    end
  end

  // The code table acknowledges in the completion cycle from its own flops,
  // so its writes and the APB transfer end together. PREADY is also gated by
  // the reset input to be low in the first cycle of a reset.
  assign o_pready   = (pready_r || ct_ack) && i_rst_n;
  assign o_pslverr  = ct_ack ? i_ct_err : pslverr_r;
  assign o_prdata   = ct_ack ? (i_ct_err ? '0 : i_ct_rdata) : prdata_r;
  assign o_ct_req   = ct_req_r;
  assign o_ct_write = write_r;
  assign o_ct_addr  = addr_r;
  assign o_ct_wdata = wdata_r;

  // LOCAL WRITES
  // Writes take effect in the response cycle, from the captured transfer.
  logic               wr_ctrl;
  logic               wr_abort;
  logic               wr_irq_status;
  logic               wr_irq_enable;
  logic               wr_park;
  logic               wr_shadow;
  logic               wr_stream;
  logic [ENTRY_W-1:0] wr_entry;

  assign wr_ctrl       = local_write_r && (addr_r == REG_CTRL);
  assign wr_abort      = local_write_r && (addr_r == REG_ING_ABORT);
  assign wr_irq_status = local_write_r && (addr_r == REG_IRQ_STATUS);
  assign wr_irq_enable = local_write_r && (addr_r == REG_IRQ_ENABLE);
  assign wr_park       = local_write_r && (addr_r == REG_CORE_PARK);
  assign wr_shadow     = local_write_r && ((addr_r & MCS_WINDOW_MASK) == REG_MCS_SHADOW_BASE);
  assign wr_stream     = addr_r[MCS_STREAM_BIT];
  assign wr_entry      = addr_r[MCS_ENTRY_LSB+:ENTRY_W];

  // CONTROL AND SHADOW MAPS
  logic [NUM_STREAMS-1:0] abort_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_et_r    <= 1'b0;
      irq_enable_r <= '0;
      park_r       <= '0;
      shadow_r     <= '0;
      abort_r      <= '0;
    end else begin
      abort_r <= '0;
      if (wr_ctrl) begin
        ctrl_et_r <= wdata_r[0];
      end
      if (wr_abort) begin
        abort_r <= wdata_r[NUM_STREAMS-1:0];
      end
      if (wr_irq_enable) begin
        irq_enable_r <= wdata_r[IRQ_W-1:0];
      end
      if (wr_park) begin
        park_r <= wdata_r[NUM_CORES-1:0];
      end
      if (wr_shadow) begin
        shadow_r[wr_stream][wr_entry] <= wdata_r[MCS_W-1:0];
      end
    end
  end

  assign o_early_term = ctrl_et_r;
  assign o_abort      = abort_r;
  assign o_core_park  = park_r;
  assign o_map_shadow = shadow_r;

  // INTERRUPT CAUSES
  // A cause that arrives in the cycle of its W1C write stays set.
  logic [IRQ_W-1:0] irq_events;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_status_nxt;
  logic             irq_r;

  always_comb begin
    irq_events               = '0;
    irq_events[IRQ_HDR_ERR0] = i_hdr_err[0];
    irq_events[IRQ_HDR_ERR1] = i_hdr_err[1];
    irq_events[IRQ_LEN_ERR0] = i_len_err[0];
    irq_events[IRQ_LEN_ERR1] = i_len_err[1];
    irq_events[IRQ_COMMIT0]  = i_commit_landed[0];
    irq_events[IRQ_COMMIT1]  = i_commit_landed[1];
    irq_clear                = wr_irq_status ? wdata_r[IRQ_W-1:0] : '0;
    irq_status_nxt           = (irq_status_r & ~irq_clear) | irq_events;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_r        <= |(irq_status_nxt & (wr_irq_enable ? wdata_r[IRQ_W-1:0] : irq_enable_r));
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
        hdr_drop_r[s] <= hdr_drop_r[s] + COUNT_W'(i_hdr_err[s]);
        len_err_r[s]  <= len_err_r[s] + COUNT_W'(i_len_err[s]);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (NUM_CORES > FIELD_W || LBUF_OCC_W > FIELD_W || ROB_OCC_W > FIELD_W) begin : g_size_check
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
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(irq_status_r & irq_enable_r));
  a_shadow_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_shadow |-> !i_commit_pending[wr_stream]);
`endif

endmodule
