// Snoop timeouts. One expired owner per cycle is picked round robin and the pick is
// registered, and in the next cycle that owner resends, waits, settles or
// quarantines its silent agents. The register keeps the pick off the owners' timer
// and job state, at the cost of one cycle on every timeout.
module lhn_snoop_expire
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
#(
    localparam int OWNER_INDEX_W = (OWNERS > 1) ? $clog2(OWNERS) : 1
) (
    input logic clk,
    input logic rst_n,

    // owner state
    input logic       [OWNERS-1:0] expired,
    input logic       [OWNERS-1:0] expire_resend,
    input logic       [OWNERS-1:0] expire_quarantine,
    input agent_vec_t              silent           [OWNERS],

    // the owner that acts on its expiry, and its resend toward the fan-out
    output logic [OWNERS-1:0] expire_grant,
    output logic [OWNERS-1:0] resend,

    // expiry events
    output logic                     expire_fire,
    output logic                     expire_is_resend,
    output logic                     expire_is_quarantine,
    output logic [OWNER_INDEX_W-1:0] expire_index,
    output agent_t                   quarantine_agent,

    output logic       snp_ras_quarantine_valid,
    output agent_vec_t snp_ras_quarantine
);

  owner_vec_t                        pick_request;
  owner_vec_t                        pick_grant;
  logic       [ OWNER_INDEX_W-1:0]   pick_index;
  logic                              pick_valid;
  owner_vec_t                        pick_q;
  logic       [ OWNER_INDEX_W-1:0]   pick_index_q;
  agent_vec_t                        expire_silent;
  logic       [          OWNERS-1:0] silent_found;
  agent_vec_t [          OWNERS-1:0] silent_onehot;
  logic       [$clog2(AGENTS)-1:0]   silent_first        [OWNERS];
  logic       [$clog2(AGENTS)-1:0]   quarantine_index;

  // Pick
  // An owner still shows its expiry in the cycle it acts, so when it is the only one
  // it is picked again. That pick finds the expiry gone and does nothing. Masking
  // the request with the pick register instead put the register's fan-out in front
  // of the arbiter and missed the clock.
  assign pick_request = expired;

  lhn_rr_arb #(
      .N(OWNERS)
  ) u_expire_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (pick_request),
      .advance    (1'b1),
      .grant      (pick_grant),
      .grant_index(pick_index),
      .grant_valid(pick_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q <= '0;
    end else begin
      pick_q <= pick_valid ? pick_grant : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      pick_index_q <= pick_index;
    end
  end

  // Expiry
  // An owner whose job settled while it was held in the register has dropped its
  // expiry by then, and does nothing.
  assign expire_grant = pick_q & expired;
  assign resend = expire_grant & expire_resend;
  assign expire_fire = |expire_grant;
  assign expire_is_resend = |resend;
  assign expire_is_quarantine = |(expire_grant & expire_quarantine);
  assign expire_index = pick_index_q;

  // Every owner finds its lowest silent agent beside the pick, so only that index
  // passes the grant mux on its way to the event record.
  for (genvar owner = 0; owner < OWNERS; owner++) begin : gen_silent_first
    lhn_ffs #(
        .N(AGENTS)
    ) u_silent_ffs (
        .in    (silent[owner]),
        .found (silent_found[owner]),
        .onehot(silent_onehot[owner]),
        .index (silent_first[owner])
    );
  end

  always_comb begin
    expire_silent    = '0;
    quarantine_index = '0;
    for (int owner = 0; owner < OWNERS; owner++) begin
      expire_silent    = expire_silent | (silent[owner] & {AGENTS{pick_q[owner]}});
      quarantine_index = quarantine_index |
          (silent_first[owner] & {$clog2(AGENTS){pick_q[owner]}});
    end
  end

  assign quarantine_agent = AGENT_W'(quarantine_index);

  // Quarantine toward the RAS unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_ras_quarantine_valid <= 1'b0;
    end else begin
      snp_ras_quarantine_valid <= expire_is_quarantine;
    end
  end

  always_ff @(posedge clk) begin
    if (expire_is_quarantine) begin
      snp_ras_quarantine <= expire_silent;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  logic unused_search;
  assign unused_search = ^{silent_found, silent_onehot};
  // verilator lint_on UNUSEDSIGNAL

endmodule
