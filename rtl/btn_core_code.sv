// Block mask bit and shift of one block column in every row of every slot's code.
module btn_core_code
  import btn_pkg::*;
#(
    parameter int Z = 64,
    parameter int SLOTS = 4,
    localparam int ZW = $clog2(Z),
    localparam int SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input logic i_clk,

    // FRAME ENTRY FROM THE LOAD STAGE
    input logic                        i_enter_en,
    input logic [  SLOT_W-1:0]         i_enter_slot,
    input logic [MAX_ROWS-1:0]         i_enter_mask,
    input logic [MAX_ROWS-1:0][ZW-1:0] i_enter_shift,

    // ROW READ AT P0
    input  logic [ SLOT_W-1:0] i_next_slot,  // slot and row of the next cycle's P0
    input  logic [LAYER_W-1:0] i_next_row,
    output logic               o_mask,
    output logic [     ZW-1:0] o_shift
);

  // The simulator keeps this module out of line, because inlined copies of
  // every instance triple the C++ of a build.
  /* verilator no_inline_module */

  logic [SLOTS-1:0][MAX_ROWS-1:0]         mask_r;
  logic [SLOTS-1:0][MAX_ROWS-1:0][ZW-1:0] shift_r;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    always_ff @(posedge i_clk) begin
      if (i_enter_en && i_enter_slot == SLOT_W'(slot)) begin
        mask_r[slot]  <= i_enter_mask;
        shift_r[slot] <= i_enter_shift;
      end
    end
  end

  // READ SELECTS
  // Registered here, so each select net of the core drives one flop per
  // column. The copies are kept, because a flat run would merge them.
  logic [ SLOT_W-1:0] read_slot_r;
  logic [LAYER_W-1:0] read_row_r;

  (* keep *)
  always_ff @(posedge i_clk) begin
    read_slot_r <= i_next_slot;
    read_row_r  <= i_next_row;
  end

  assign o_mask  = mask_r[read_slot_r][read_row_r];
  assign o_shift = shift_r[read_slot_r][read_row_r];

endmodule
