// Local copy of the slot entry and move decisions for one column or channel.
module btn_core_decision #(
    parameter  int SLOTS  = 4,
    localparam int SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic              i_enter_en,
    input  logic [SLOT_W-1:0] i_enter_slot,
    input  logic [SLOT_W-1:0] i_move_slot,
    output logic              o_enter_en,
    output logic [SLOT_W-1:0] o_enter_slot,
    output logic [SLOT_W-1:0] o_move_slot
);

  // Each instance keeps its own flops, so a decision net of the core drives
  // one flop per column or channel and not the whole module. A flat run would
  // otherwise merge the copies back into one net.
  logic              enter_en_r;
  logic [SLOT_W-1:0] enter_slot_r;
  logic [SLOT_W-1:0] move_slot_r;

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enter_en_r <= 1'b0;
    end else begin
      enter_en_r <= i_enter_en;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    enter_slot_r <= i_enter_slot;
    move_slot_r  <= i_move_slot;
  end

  assign o_enter_en   = enter_en_r;
  assign o_enter_slot = enter_slot_r;
  assign o_move_slot  = move_slot_r;

endmodule
