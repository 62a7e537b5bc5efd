// Reserve, pool and credit invariants of lhn_ingress. Pool sizes are recounted here
// from the tracker vectors, and credits are followed per agent and class from the
// events that create and spend them.

module lhn_ingress_chk
  import lhn_pkg::*;
  import lhn_cfg_pkg::*;
#(
    localparam int CLASSES = 2 ** $bits(credit_class_e),
    localparam int COUNT_W = $clog2(TRACKERS + 1),
    localparam int OWED_W  = TXN_W + 1,
    localparam int HELD_W  = $clog2(TRACKERS + 1)
) (
    input logic       clk,
    input logic       rst_n,
    input logic       req_ready,
    input logic       dir_ing_init_done,
    input agent_vec_t ras_ing_quarantine,
    input trk_vec_t   trk_ing_free,
    input logic       ing_alloc_valid,
    input trk_t       ing_alloc_id,

    // I1 decision
    input logic          valid_i1_q,
    input req_t          req_i1,
    input credit_class_e class_i1,
    input logic          payload_ok_i1,
    input logic          credited_i1,
    input logic          alloc_free_i1,
    input logic          retry_i1,
    input logic          release_i1,
    input logic          queue_push,
    input logic          queue_push_ready,

    // pool
    input trk_vec_t               free_q,
    input trk_vec_t               held_q,
    input trk_vec_t               writeback_q,
    input trk_vec_t               free_f1_q,
    input trk_vec_t               free_f2_q,
    input logic     [COUNT_W-1:0] available_count_q,
    input logic     [COUNT_W-1:0] headroom_q,

    // grants and credits
    input logic                        grant_fire,
    input credit_class_e               grant_class,
    input rsp_t                        grant_rsp,
    input logic                        reclaim_fire,
    input logic          [CLASSES-1:0] reclaim_class_take,
    input agent_vec_t                  reclaim_onehot    [CLASSES],
    input logic          [ OWED_W-1:0] owed              [CLASSES][AGENTS],
    input logic          [ HELD_W-1:0] held              [CLASSES][AGENTS],
    input logic          [COUNT_W-1:0] read_granted_q
);

  // Assertions are disabled by the asynchronous reset on purpose
  // verilator lint_off SYNCASYNCNET

  function automatic int count_ones(trk_vec_t bits);
    int total;
    total = 0;
    for (int entry = 0; entry < TRACKERS; entry++) total += int'(bits[entry]);
    return total;
  endfunction

  int     available;
  int     writebacks_in_flight;
  int     writeback_credits_held;
  int     held_total;
  int     read_credits_held;
  logic   writeback_owed;
  agent_t grant_agent;
  logic   writeback_i1;

  assign available            = count_ones(free_q & ~held_q);
  assign writebacks_in_flight = count_ones(~free_q & writeback_q);
  assign grant_agent          = grant_rsp.dest;
  assign writeback_i1         = class_i1 == CLASS_WRITEBACK;

  always_comb begin
    writeback_credits_held = 0;
    held_total             = 0;
    read_credits_held      = 0;
    writeback_owed         = 1'b0;
    for (int agent = 0; agent < AGENTS; agent++) begin
      writeback_credits_held += int'(held[CLASS_WRITEBACK][agent]);
      read_credits_held += int'(held[CLASS_READ][agent]);
      held_total += int'(held[CLASS_WRITEBACK][agent]) + int'(held[CLASS_READ][agent]);
      if (owed[CLASS_WRITEBACK][agent] != '0 && !ras_ing_quarantine[agent]) writeback_owed = 1'b1;
    end
  end

  // Request ready. The first clock edge samples the start state, which a simulator
  // leaves unreset when the reset input is already low at time zero, so the reset
  // check starts at the second edge.
  // verilator lint_off PROCASSINIT
  logic started = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) begin
    started <= 1'b1;
  end

  ready_low_in_reset :
  assert property (@(posedge clk) started && !rst_n |-> !req_ready)
  else $error("ingress: request ready high in reset");

  ready_low_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !dir_ing_init_done |=> !req_ready)
  else $error("ingress: request ready high before the init walk ended");

  queue_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_push_ready)
  else $error("ingress: response lost to a full queue");

  // Pool counters against the vectors
  available_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) int'(available_count_q) == available)
  else $error("ingress: available count %0d, vectors give %0d", available_count_q, available);

  headroom_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(headroom_q) == available + writebacks_in_flight)
  else
    $error("ingress: headroom %0d, vectors give %0d", headroom_q, available + writebacks_in_flight);

  held_pool_matches_credits :
  assert property (@(posedge clk) disable iff (!rst_n) count_ones(held_q) == held_total)
  else $error("ingress: %0d trackers held for %0d credits", count_ones(held_q), held_total);

  held_trackers_are_free :
  assert property (@(posedge clk) disable iff (!rst_n) (held_q & ~free_q) == '0)
  else $error("ingress: held tracker is allocated");

  free_only_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
    (trk_ing_free & (free_q | free_f1_q | free_f2_q)) == '0)
  else
    $error(
        "ingress: free pulse %0h for a tracker that is not allocated",
        trk_ing_free & (free_q | free_f1_q | free_f2_q)
    );

  // Allocation
  alloc_of_free :
  assert property (@(posedge clk) disable iff (!rst_n) ing_alloc_valid |-> free_q[ing_alloc_id])
  else $error("ingress: allocation of busy tracker %0d", ing_alloc_id);

  credited_alloc_of_held :
  assert property (@(posedge clk) disable iff (!rst_n) credited_i1 |-> held_q[ing_alloc_id])
  else $error("ingress: credited request did not take a held tracker");

  uncredited_alloc_of_unheld :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_free_i1 |-> !held_q[ing_alloc_id])
  else $error("ingress: uncredited request took held tracker %0d", ing_alloc_id);

  credited_never_retried :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_i1_q && payload_ok_i1 && credited_i1 |-> !retry_i1)
  else $error("ingress: credited request retried");

  // Reserve rule. A READ leaves WB_RESERVE minus the writebacks in flight available,
  // after the grant of the same cycle, and a writeback or evict is retried only when the
  // grant took the last available tracker or none was left.
  read_keeps_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_free_i1 && !writeback_i1 |->
      available - int'(grant_fire) - 1 >= WB_RESERVE - writebacks_in_flight)
  else $error("ingress: READ allocation broke the reserve");

  writeback_finds_tracker :
  assert property (@(posedge clk) disable iff (!rst_n)
    retry_i1 && writeback_i1 && payload_ok_i1 |-> available == int'(grant_fire))
  else $error("ingress: writeback retried with %0d trackers available", available);

  writeback_reserve_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    retry_i1 && writeback_i1 && payload_ok_i1 |->
      writebacks_in_flight + writeback_credits_held +
      int'(grant_fire && grant_class == CLASS_WRITEBACK) >= WB_RESERVE)
  else
    $error(
        "ingress: writeback retried with %0d writebacks in flight and %0d held",
        writebacks_in_flight,
        writeback_credits_held
    );

  // Grants
  grant_of_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_fire |-> owed[grant_class][grant_agent] != '0 && !ras_ing_quarantine[grant_agent])
  else $error("ingress: grant to agent %0d without an owed credit", grant_agent);

  grant_has_tracker :
  assert property (@(posedge clk) disable iff (!rst_n) grant_fire |-> available >= 1)
  else $error("ingress: grant without an available tracker");

  // Granted read credits, counted apart for the grant limit of one per eight trackers
  read_granted_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(read_granted_q) == read_credits_held && read_credits_held <= TRACKERS / 8)
  else $error("ingress: %0d read credits counted, %0d held", read_granted_q, read_credits_held);

  read_grant_after_writebacks :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_fire && grant_class == CLASS_READ |-> !writeback_owed)
  else $error("ingress: READ grant while a writeback credit is owed");

  read_grant_keeps_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_fire && grant_class == CLASS_READ |->
      available - 1 >= WB_RESERVE - writebacks_in_flight)
  else $error("ingress: READ grant broke the reserve");

  // Credit accounting per agent and class: every retry makes one credit, and every
  // credit ends consumed, released, reclaimed or cleared by quarantine.
  longint issued_q[CLASSES][AGENTS];
  longint spent_q[CLASSES][AGENTS];
  logic credit_mismatch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int class_index = 0; class_index < CLASSES; class_index++) begin
        for (int agent = 0; agent < AGENTS; agent++) begin
          issued_q[class_index][agent] <= 0;
          spent_q[class_index][agent]  <= 0;
        end
      end
    end else begin
      for (int class_index = 0; class_index < CLASSES; class_index++) begin
        for (int agent = 0; agent < AGENTS; agent++) begin
          longint issued;
          longint spent;
          issued = issued_q[class_index][agent];
          spent  = spent_q[class_index][agent];
          if (retry_i1 && int'(req_i1.src) == agent && int'(class_i1) == class_index) begin
            issued++;
          end
          if ((credited_i1 || release_i1) && int'(req_i1.src) == agent &&
              int'(class_i1) == class_index) begin
            spent++;
          end
          if (reclaim_class_take[class_index] && reclaim_onehot[class_index][agent]) spent++;
          if (ras_ing_quarantine[agent]) spent += longint'(owed[class_index][agent]);
          issued_q[class_index][agent] <= issued;
          spent_q[class_index][agent]  <= spent;
        end
      end
    end
  end

  always_comb begin
    credit_mismatch = 1'b0;
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      for (int agent = 0; agent < AGENTS; agent++) begin
        if (longint'(owed[class_index][agent]) + longint'(held[class_index][agent]) !=
            issued_q[class_index][agent] - spent_q[class_index][agent]) begin
          credit_mismatch = 1'b1;
        end
      end
    end
  end

  credits_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) !credit_mismatch)
  else $error("ingress: owed plus held credits differ from credits issued less spent");

  reclaim_only_held :
  assert property (@(posedge clk) disable iff (!rst_n) reclaim_fire |-> held_q != '0)
  else $error("ingress: reclaim with no held tracker");

  // Starvation bound per class: an agent owed a credit is granted before any other
  // agent is granted twice in that class.
  for (genvar class_index = 0; class_index < CLASSES; class_index++) begin : gen_bound
    agent_vec_t granted_since_q[AGENTS];
    agent_vec_t pending;
    logic       granted_now;
    logic       passed_twice;

    for (genvar agent = 0; agent < AGENTS; agent++) begin : gen_pending
      assign pending[agent] = owed[class_index][agent] != '0 && !ras_ing_quarantine[agent];
    end

    assign granted_now = grant_fire && int'(grant_class) == class_index;

    always_comb begin
      passed_twice = 1'b0;
      for (int agent = 0; agent < AGENTS; agent++) begin
        if (pending[agent] && granted_now && int'(grant_agent) != agent &&
            granted_since_q[agent][grant_agent]) begin
          passed_twice = 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int agent = 0; agent < AGENTS; agent++) granted_since_q[agent] <= '0;
      end else begin
        for (int agent = 0; agent < AGENTS; agent++) begin
          if (!pending[agent] || (granted_now && int'(grant_agent) == agent)) begin
            granted_since_q[agent] <= '0;
          end else if (granted_now) begin
            granted_since_q[agent][grant_agent] <= 1'b1;
          end
        end
      end
    end

    grant_starvation_bound :
    assert property (@(posedge clk) disable iff (!rst_n) !passed_twice)
    else
      $error(
          "ingress: class %0d agent %0d granted twice ahead of an owed agent",
          class_index,
          grant_agent
      );
  end

endmodule
