// Formal harness of the context states, watching one freely chosen context through the readback port.
module tgl_ctx_state_formal
  import tgl_pkg::*;
#(
    parameter int NUM_BANKS = 2,
    parameter int NUM_PRB   = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              dp_reset,
    input logic              claim,
    input logic              claim_bank,
    input logic [ PRB_W-1:0] claim_prb,
    input logic [SLOT_W-1:0] claim_owner,
    input logic              ready_set,
    input logic              ready_bank,
    input logic [ PRB_W-1:0] ready_prb,
    input logic [SLOT_W-1:0] ready_owner,
    input logic              release_valid,
    input logic              release_bank,
    input logic [SLOT_W-1:0] release_slot,
    input logic              query_bank,
    input logic [ PRB_W-1:0] query_prb,
    input logic              watch_bank,  // the watched context, held after the first cycle
    input logic [ PRB_W-1:0] watch_prb
);

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // DUT
  logic                    claim_free;
  logic                    ready_done;
  ctx_state_e              query_state;
  logic       [SLOT_W-1:0] query_owner;
  ctx_state_e              state;
  logic       [SLOT_W-1:0] owner;

  tgl_ctx_state #(
      .NUM_BANKS(NUM_BANKS),
      .NUM_PRB  (NUM_PRB)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .dp_reset      (dp_reset),
      .claim         (claim),
      .claim_bank    (claim_bank),
      .claim_prb     (claim_prb),
      .claim_owner   (claim_owner),
      .claim_free    (claim_free),
      .ready_set     (ready_set),
      .ready_bank    (ready_bank),
      .ready_prb     (ready_prb),
      .ready_owner   (ready_owner),
      .ready_done    (ready_done),
      .release_valid (release_valid),
      .release_bank  (release_bank),
      .release_slot  (release_slot),
      .query_bank    (query_bank),
      .query_prb     (query_prb),
      .query_state   (query_state),
      .query_owner   (query_owner),
      .readback_bank (watch_bank),
      .readback_prb  (watch_prb),
      .readback_state(state),
      .readback_owner(owner)
  );

  // ENVIRONMENT
  logic              watch_bank_q;
  logic [ PRB_W-1:0] watch_prb_q;

  always_ff @(posedge clk) begin
    watch_bank_q <= watch_bank;
    watch_prb_q  <= watch_prb;
  end

  always_comb begin
    if (!started) assume (!rst_n);
    if (started) assume (watch_bank == watch_bank_q && watch_prb == watch_prb_q);
    assume (int'(watch_bank) < NUM_BANKS && int'(watch_prb) < NUM_PRB);
  end

  // PREVIOUS CYCLE
  logic              checking;
  logic              was_live;
  ctx_state_e        state_q;
  logic [SLOT_W-1:0] owner_q;
  logic              claimed_q;  // the watched context was claimed
  logic [SLOT_W-1:0] claim_owner_q;
  logic              readied_q;  // ready_set named the watched context
  logic [SLOT_W-1:0] ready_owner_q;
  logic              released_q;  // a release named the watched context's bank
  logic [SLOT_W-1:0] release_slot_q;

  assign checking = started && rst_n && !dp_reset;

  always_ff @(posedge clk) begin
    was_live       <= checking;
    state_q        <= state;
    owner_q        <= owner;
    claimed_q      <= claim && claim_bank == watch_bank && claim_prb == watch_prb;
    claim_owner_q  <= claim_owner;
    readied_q      <= ready_set && ready_bank == watch_bank && ready_prb == watch_prb;
    ready_owner_q  <= ready_owner;
    released_q     <= release_valid && release_bank == watch_bank;
    release_slot_q <= release_slot;
  end

  // OWNERSHIP
  always_comb begin
    if (checking) begin
      assert (state == CTX_FREE || state == CTX_BUSY || state == CTX_READY);
    end
    if (checking && was_live) begin
      if (state == CTX_BUSY && state_q != CTX_BUSY) begin
        assert (state_q == CTX_FREE && claimed_q && owner == claim_owner_q);
      end
      if (state == CTX_READY && state_q != CTX_READY) begin
        assert (state_q == CTX_BUSY && readied_q && ready_owner_q == owner_q && owner == owner_q);
      end
      if (state == CTX_FREE && state_q != CTX_FREE) begin
        assert (released_q && release_slot_q == owner_q);
      end
      if (state != CTX_FREE && state_q != CTX_FREE) begin
        assert (owner == owner_q);
      end
      if (state_q == CTX_READY) begin
        assert (state != CTX_BUSY);
      end
      if (released_q && release_slot_q != owner_q && state_q != CTX_FREE) begin
        assert (state != CTX_FREE && owner == owner_q);
      end
    end
  end

  // PORTS
  always_comb begin
    if (checking) begin
      if (claim_bank == watch_bank && claim_prb == watch_prb) begin
        assert (claim_free == (state == CTX_FREE));
      end
      if (query_bank == watch_bank && query_prb == watch_prb) begin
        assert (query_state == state && query_owner == owner);
      end
      if (int'(claim_prb) >= NUM_PRB) assert (!claim_free);
      if (ready_done) begin
        assert (ready_set);
      end
      if (ready_done && ready_bank == watch_bank && ready_prb == watch_prb) begin
        assert (state == CTX_BUSY && owner == ready_owner);
      end
    end
  end

  // COVERS
  always_comb begin
    if (checking && was_live) begin
      cover (state == CTX_BUSY && state_q == CTX_FREE);
      cover (state == CTX_READY && state_q == CTX_BUSY);
      cover (state == CTX_FREE && state_q == CTX_READY);
      cover (state == CTX_FREE && state_q == CTX_BUSY);
      cover (state_q == CTX_READY && released_q && release_slot_q != owner_q);
      cover (state_q == CTX_READY && claimed_q && claim_owner_q != owner_q);
      cover (state_q == CTX_BUSY && readied_q && ready_owner_q != owner_q);
    end
  end

endmodule
