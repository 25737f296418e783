// Error counter, snapshot and STAT wait-state checks of the register block, bound in for simulation.
module btn_csr_sva
  import btn_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_psel,
    input logic                   i_penable,
    input logic                   i_pwrite,
    input logic [ APB_ADDR_W-1:0] i_paddr,
    input logic [           31:0] i_pwdata,
    input logic [            3:0] i_pstrb,
    input logic                   i_pready,
    input logic [           31:0] i_prdata,
    input logic                   i_pslverr,
    input logic [NUM_STREAMS-1:0] i_hdr_err,
    input logic [NUM_STREAMS-1:0] i_len_err,
    input logic                   i_snapshot,
    input logic                   i_st_ack,
    input logic [     STAT_W-1:0] i_st_rdata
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
  localparam int COUNTER_LSB = 2;

  // TRANSFER KINDS
  logic access;
  logic done;
  logic stat_read;
  logic local_access;
  logic snap_write;
  logic counter_read;
  logic [$clog2(COUNTERS)-1:0] counter;

  assign access = i_psel && i_penable;
  assign done = access && i_pready;
  assign stat_read = !i_pwrite && (i_paddr[WORD_OFFSET_W-1:0] == '0)
      && ((i_paddr & STAT_WINDOW_MASK) == REG_STAT_BASE)
      && (32'(i_paddr[STAT_COUNTER_LSB+:STAT_COUNTER_W]) < STAT_COUNTERS);
  assign local_access = !stat_read && !((i_paddr == REG_CT_WSEL) || (i_paddr == REG_COMMIT)
      || (i_paddr == REG_COMMIT_STS) || ((i_paddr & CODE_WINDOW_MASK) == REG_CODE_BASE)
      || ((i_paddr & MCS_WINDOW_MASK) == REG_MCS_ACTIVE_BASE) || i_paddr[CT_DATA_BIT]);
  assign snap_write = i_pwrite && (i_paddr == REG_STAT_SNAP) && (i_pstrb == 4'hF)
      && (i_pwdata == 32'd1);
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

endmodule
