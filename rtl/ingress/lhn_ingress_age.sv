// Age order among the waiting fresh requests of one filter set.
module lhn_ingress_age
  import lhn_pkg::*;
#(
    parameter int unsigned SLOTS = 64
) (
    input logic clk,
    input logic rst_n,

    // SLOTS
    input logic [SLOTS-1:0]                slot_valid,
    input logic [SLOTS-1:0][SET_W_MAX-1:0] slot_set,
    input logic [SLOTS-1:0]                slot_leave,  // the slot empties at this edge

    // ACCEPTANCE
    input  logic                 push,
    input  logic [    SLOTS-1:0] push_slot,     // one-hot
    input  logic [SET_W_MAX-1:0] push_set,
    output logic                 push_set_busy, // a waiting fresh request is on the set

    output logic [SLOTS-1:0] oldest  // no older waiting slot on the set
);

  logic [SLOTS-1:0][SLOTS-1:0] older;  // older waiting slots on the same set

  // ACCEPTANCE COMPARE
  // A slot that leaves in this cycle is not older than the new one.
  logic [SLOTS-1:0] same_set;
  logic [SLOTS-1:0] captured;

  always_comb begin
    for (int s = 0; s < int'(SLOTS); s++) begin
      same_set[s] = slot_valid[s] && (slot_set[s] == push_set);
    end
  end

  assign push_set_busy = |same_set;
  assign captured      = same_set & ~slot_leave;

  // OLDER VECTORS
  // A row is captured when its slot is written, and a column is cleared when
  // its slot leaves. Rows of empty slots are never read.
  for (genvar s = 0; s < int'(SLOTS); s++) begin : g_row
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        older[s] <= '0;
      end else if (push && push_slot[s]) begin
        older[s] <= captured;
      end else begin
        older[s] <= older[s] & ~slot_leave;
      end
    end

    assign oldest[s] = older[s] == '0;
  end

endmodule
