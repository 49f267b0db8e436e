module kmap_slot (
    input  wire clk,
    input  wire rst_n,
    input  wire slot_hold_next,
    output reg  slot_hold,
    output reg  slot_phase
);

  (* keep *) always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_hold  <= 1'b0;
      slot_phase <= 1'b0;
    end else begin
      slot_hold <= slot_hold_next;
      if (!slot_hold) begin
        slot_phase <= ~slot_phase;
      end
    end
  end

endmodule
