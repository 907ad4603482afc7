// State and owning job slot of every context in the store.
module tgl_ctx_state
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

    // CLAIM
    input  logic              claim,
    input  logic              claim_bank,
    input  logic [ PRB_W-1:0] claim_prb,
    input  logic [SLOT_W-1:0] claim_owner,
    output logic              claim_free,

    // READY
    input  logic              ready_set,
    input  logic              ready_bank,
    input  logic [ PRB_W-1:0] ready_prb,
    input  logic [SLOT_W-1:0] ready_owner,
    output logic              ready_done,

    // RELEASE
    input logic              release_valid,
    input logic              release_bank,
    input logic [SLOT_W-1:0] release_slot,

    // QUERY
    input  logic                    query_bank,
    input  logic       [ PRB_W-1:0] query_prb,
    output ctx_state_e              query_state,
    output logic       [SLOT_W-1:0] query_owner,

    // READBACK QUERY
    input  logic                    readback_bank,
    input  logic       [ PRB_W-1:0] readback_prb,
    output ctx_state_e              readback_state,
    output logic       [SLOT_W-1:0] readback_owner
);

  ctx_state_e              state_q           [NUM_BANKS][NUM_PRB];
  logic       [SLOT_W-1:0] owner_q           [NUM_BANKS][NUM_PRB];

  ctx_state_e              claim_state;
  ctx_state_e              ready_state;
  logic       [SLOT_W-1:0] ready_owner_q;
  logic                    ready_match;

  // QUERIES
  // Each read indexes the arrays directly, so it is a balanced mux rather than a chain over the
  // contexts. An index past NUM_PRB reads as FREE.
  logic                    claim_in_range;
  logic                    ready_in_range;
  logic                    query_in_range;
  logic                    readback_in_range;

  assign claim_in_range = int'(claim_bank) < NUM_BANKS && int'(claim_prb) < NUM_PRB;
  assign ready_in_range = int'(ready_bank) < NUM_BANKS && int'(ready_prb) < NUM_PRB;
  assign query_in_range = int'(query_bank) < NUM_BANKS && int'(query_prb) < NUM_PRB;
  assign readback_in_range = int'(readback_bank) < NUM_BANKS && int'(readback_prb) < NUM_PRB;

  always_comb begin
    claim_state    = CTX_FREE;
    ready_state    = CTX_FREE;
    ready_owner_q  = '0;
    query_state    = CTX_FREE;
    query_owner    = '0;
    readback_state = CTX_FREE;
    readback_owner = '0;
    if (claim_in_range) claim_state = state_q[claim_bank][claim_prb];
    if (ready_in_range) begin
      ready_state   = state_q[ready_bank][ready_prb];
      ready_owner_q = owner_q[ready_bank][ready_prb];
    end
    if (query_in_range) begin
      query_state = state_q[query_bank][query_prb];
      query_owner = owner_q[query_bank][query_prb];
    end
    if (readback_in_range) begin
      readback_state = state_q[readback_bank][readback_prb];
      readback_owner = owner_q[readback_bank][readback_prb];
    end
  end

  assign claim_free = claim_state == CTX_FREE && claim_in_range;

  // A context freed by a release in the same cycle stays FREE, so its late last write is dropped.
  assign ready_match = ready_state == CTX_BUSY && ready_owner_q == ready_owner &&
      !(release_valid && release_bank == ready_bank && release_slot == ready_owner);
  assign ready_done = ready_set && ready_match;

  // STATE UPDATE
  always_ff @(posedge clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int prb = 0; prb < NUM_PRB; prb++) begin
        if (!rst_n || dp_reset) begin
          state_q[bank][prb] <= CTX_FREE;
          owner_q[bank][prb] <= '0;
        end else if (release_valid && release_bank == 1'(bank) && state_q[bank][prb] != CTX_FREE &&
                     owner_q[bank][prb] == release_slot) begin
          state_q[bank][prb] <= CTX_FREE;
        end else if (claim && claim_bank == 1'(bank) && claim_prb == PRB_W'(prb) &&
                     state_q[bank][prb] == CTX_FREE) begin
          state_q[bank][prb] <= CTX_BUSY;
          owner_q[bank][prb] <= claim_owner;
        end else if (ready_done && ready_bank == 1'(bank) && ready_prb == PRB_W'(prb)) begin
          state_q[bank][prb] <= CTX_READY;
        end
      end
    end
  end

endmodule
