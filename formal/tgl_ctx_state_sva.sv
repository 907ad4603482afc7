// Ownership checks of the context states, bound into every instance.
module tgl_ctx_state_sva
  import tgl_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int NUM_BANKS = tgl_pkg::NUM_BANKS,
    parameter int NUM_PRB   = tgl_pkg::NUM_PRB
    // verilator lint_on VARHIDDEN
) (
    input logic clk,
    input logic rst_n,
    input logic dp_reset,

    input ctx_state_e              state[NUM_BANKS][NUM_PRB],
    input logic       [SLOT_W-1:0] owner[NUM_BANKS][NUM_PRB],

    input logic              claim,
    input logic              claim_bank,
    input logic [ PRB_W-1:0] claim_prb,
    input logic [SLOT_W-1:0] claim_owner,
    input logic              claim_free,
    input logic              ready_set,
    input logic              ready_bank,
    input logic [ PRB_W-1:0] ready_prb,
    input logic [SLOT_W-1:0] ready_owner,
    input logic              release_valid,
    input logic              release_bank,
    input logic [SLOT_W-1:0] release_slot
);

  logic reset;

  assign reset = !rst_n || dp_reset;

  // CLAIM PORT
  assert property (@(posedge clk) disable iff (reset) claim && int'(claim_prb) < NUM_PRB |->
      claim_free == (state[claim_bank][claim_prb] == CTX_FREE))
  else $error("claim_free disagrees with the state of (%0d, %0d)", claim_bank, claim_prb);

  assert property (@(posedge clk) disable iff (reset) claim && int'(claim_prb) >= NUM_PRB |-> !claim_free)
  else $error("claim_free for PRB %0d", claim_prb);

  // PER CONTEXT
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    for (genvar prb = 0; prb < NUM_PRB; prb++) begin : g_prb
      logic              claim_here;
      logic              ready_here;
      logic              release_here;
      logic [SLOT_W-1:0] owner_prev;
      logic [SLOT_W-1:0] claim_owner_prev;

      always_ff @(posedge clk) begin
        owner_prev <= owner[bank][prb];
        claim_owner_prev <= claim_owner;
      end

      assign claim_here = claim && claim_bank == 1'(bank) && claim_prb == PRB_W'(prb);
      assign ready_here = ready_set && ready_bank == 1'(bank) && ready_prb == PRB_W'(prb);
      assign release_here = release_valid && release_bank == 1'(bank);

      assert property (@(posedge clk) disable iff (reset)
          state[bank][prb] == CTX_FREE && claim_here && !release_here |=>
          state[bank][prb] == CTX_BUSY && owner[bank][prb] == claim_owner_prev)
      else $error("claim of free context (%0d, %0d) lost", bank, prb);

      assert property (@(posedge clk) disable iff (reset)
          state[bank][prb] != CTX_FREE && release_here && release_slot != owner[bank][prb] |=>
          state[bank][prb] != CTX_FREE && owner[bank][prb] == owner_prev)
      else $error("release freed context (%0d, %0d) of another slot", bank, prb);

      assert property (@(posedge clk) disable iff (reset)
          state[bank][prb] == CTX_BUSY && !(ready_here && ready_owner == owner[bank][prb]) |=>
          state[bank][prb] != CTX_READY)
      else $error("context (%0d, %0d) READY without a ready from its owner", bank, prb);

      assert property (@(posedge clk) disable iff (reset)
          state[bank][prb] == CTX_READY |=> state[bank][prb] != CTX_BUSY)
      else $error("context (%0d, %0d) claimed again before it was FREE", bank, prb);
    end
  end

endmodule

bind tgl_ctx_state tgl_ctx_state_sva #(
    .NUM_BANKS(NUM_BANKS),
    .NUM_PRB  (NUM_PRB)
) u_ctx_state_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .dp_reset     (dp_reset),
    .state        (state_q),
    .owner        (owner_q),
    .claim        (claim),
    .claim_bank   (claim_bank),
    .claim_prb    (claim_prb),
    .claim_owner  (claim_owner),
    .claim_free   (claim_free),
    .ready_set    (ready_set),
    .ready_bank   (ready_bank),
    .ready_prb    (ready_prb),
    .ready_owner  (ready_owner),
    .release_valid(release_valid),
    .release_bank (release_bank),
    .release_slot (release_slot)
);
