// Bank swap control

`include "fsy_assert.svh"

module fsy_bank_swap
  import fsy_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              swap_i,
    input  logic              release_i,
    input  logic              release_bank_i,
    input  logic [SLOT_W-1:0] release_slot_i,
    input  logic              done_i,
    input  logic [SLOT_W-1:0] done_slot_i,
    output logic              bank_o,
    output logic              bank_next_o,
    output logic              busy_o
);

  typedef enum logic [1:0] {
    SWAP_IDLE,
    SWAP_PENDING,
    SWAP_DRAINING
  } swap_state_e;

  swap_state_e             state_q;
  logic                    bank_q;
  logic        [SLOTS-1:0] slot_busy_q;
  logic        [SLOTS-1:0] slot_bank_q;
  logic                    old_busy;

  // Track the frames on each bank
  assign old_busy = |(slot_busy_q & (slot_bank_q ^{SLOTS{bank_q}}));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
      slot_bank_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (release_i && release_slot_i == SLOT_W'(slot)) begin
          slot_busy_q[slot] <= 1'b1;
          slot_bank_q[slot] <= release_bank_i;
        end else if (done_i && done_slot_i == SLOT_W'(slot)) begin
          slot_busy_q[slot] <= 1'b0;
        end
      end
    end
  end

  // Swap with the first frame released on the shadow bank. The release carries the bank
  // sampled for the frame, which may predate a swap written just before.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SWAP_IDLE;
      bank_q  <= 1'b0;
    end else begin
      case (state_q)
        SWAP_IDLE: begin
          if (swap_i) begin
            state_q <= SWAP_PENDING;
          end
        end
        SWAP_PENDING: begin
          if (release_i && release_bank_i != bank_q) begin
            state_q <= SWAP_DRAINING;
            bank_q  <= !bank_q;
          end
        end
        default: begin
          if (!old_busy) begin
            state_q <= SWAP_IDLE;
          end
        end
      endcase
    end
  end

  assign bank_o = bank_q;
  assign bank_next_o = state_q == SWAP_PENDING ? !bank_q : bank_q;
  assign busy_o = state_q != SWAP_IDLE;

  `FSY_ASSERT(BankFromSwap, release_i && release_bank_i != bank_q |-> state_q == SWAP_PENDING,
              clk_i, rst_ni)
  `FSY_ASSERT(DoneOfBusySlot, done_i |-> slot_busy_q[done_slot_i], clk_i, rst_ni)
  `FSY_ASSERT(NextBankStable, state_q != SWAP_PENDING |-> bank_next_o == bank_q, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(OutputsKnown, {bank_o, bank_next_o, busy_o}, clk_i, rst_ni)

endmodule
