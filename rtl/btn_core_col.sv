// APP registers of one block column for every slot, in the shifted domain.
module btn_core_col
  import btn_pkg::*;
  import btn_core_pkg::*;
#(
    parameter int Z = 64,
    parameter int SLOTS = 4,
    localparam int ZW = $clog2(Z),
    localparam int SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // FRAME ENTRY FROM THE LOAD STAGE
    input logic                         i_enter_en,
    input logic [SLOT_W-1:0]            i_enter_slot,
    input logic [     Z-1:0][LLR_W-1:0] i_enter_llr,   // one cycle after i_enter_en

    // ROTATION RECORD AT P0
    input  logic [SLOT_W-1:0] i_record_slot,
    output logic [    ZW-1:0] o_record,

    // READ AT P1
    input  logic [SLOT_W-1:0]            i_read_slot,
    output logic [     Z-1:0][APP_W-1:0] o_read_app,

    // WRITE-BACK AT P4
    input logic                                 i_write_en,
    input logic [ SLOT_W-1:0]                   i_write_slot,
    input logic                                 i_write_col,
    input logic [     ZW-1:0]                   i_write_shift,
    input logic [CHOICES-1:0]                   i_write_select,  // [k] from lane col - k
    input logic [CHOICES-1:0][Z-1:0][APP_W-1:0] i_write_app,

    // RESULT OF A STOPPED SLOT
    input  logic [SLOT_W-1:0] i_move_slot,
    output logic [     Z-1:0] o_move_hard,   // one cycle after i_move_slot
    output logic [    ZW-1:0] o_move_record
);

  // The simulator keeps this module out of line and its loops rolled, because
  // inlined and unrolled copies of every instance triple the C++ of a build.
  /* verilator no_inline_module */

  typedef logic [Z-1:0][APP_W-1:0] app_col_t;

  // DECISION COPIES
  // The entry is written one cycle after the decision, and the moved slot is
  // read one cycle after it.
  logic              enter_en;
  logic [SLOT_W-1:0] enter_slot;
  logic [SLOT_W-1:0] move_slot;
  logic [ SLOTS-1:0] entering;

  btn_core_decision #(
      .SLOTS(SLOTS)
  ) u_decision (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enter_en  (i_enter_en),
      .i_enter_slot(i_enter_slot),
      .i_move_slot (i_move_slot),
      .o_enter_en  (enter_en),
      .o_enter_slot(enter_slot),
      .o_move_slot (move_slot)
  );

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      entering[slot] = enter_en && enter_slot == SLOT_W'(slot);
    end
  end

  // STORAGE
  app_col_t [SLOTS-1:0]         app_r;
  logic     [SLOTS-1:0][ZW-1:0] record_r;

  // ENTRY DATA
  app_col_t                     enter_app;

  always_comb begin
    /* verilator unroll_disable */
    for (int bit_index = 0; bit_index < Z; bit_index++) begin
      logic [LLR_W-1:0] llr;
      llr = i_enter_llr[bit_index];
      enter_app[bit_index] = {{(APP_W - LLR_W) {llr[LLR_W-1]}}, llr};
    end
  end

  // WRITE-BACK RETURN
  app_col_t return_app;

  always_comb begin
    return_app = '0;
    for (int choice = 0; choice < CHOICES; choice++) begin
      return_app |= i_write_select[choice] ? i_write_app[choice] : '0;
    end
  end

  // REGISTER UPDATE
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    always_ff @(posedge i_clk) begin
      if (entering[slot]) begin
        app_r[slot]    <= enter_app;
        record_r[slot] <= '0;
      end else if (i_write_en && i_write_slot == SLOT_W'(slot) && i_write_col) begin
        app_r[slot]    <= return_app;
        record_r[slot] <= i_write_shift;
      end
    end
  end

  // READS
  logic [SLOTS-1:0][Z-1:0] app_hard;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      /* verilator unroll_disable */
      for (int bit_index = 0; bit_index < Z; bit_index++) begin
        app_hard[slot][bit_index] = app_r[slot][bit_index][APP_W-1];
      end
    end
  end

  // A P0 in the cycle after the entry decision reads the cleared record
  // before it is written.
  assign o_record      = entering[i_record_slot] ? '0 : record_r[i_record_slot];
  assign o_read_app    = app_r[i_read_slot];
  assign o_move_hard   = app_hard[move_slot];
  assign o_move_record = record_r[move_slot];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_enter_not_written_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write_en |-> !entering[i_write_slot]);

  a_return_matches_col :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_write_en |-> i_write_col == |i_write_select);
`endif

endmodule
