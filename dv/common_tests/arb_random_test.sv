// Round-robin arbiter of one size against a reference model, with starvation
// and fairness measured over the run

module arb_random_test #(
    parameter int N = 4,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam int PHASE_CYCLES = 500;
  localparam int RESET_PERIOD = 6000;
  localparam int FAIR_ROUNDS = 50;

  logic             rst_n;
  logic [    N-1:0] req;
  logic             advance;
  logic [    N-1:0] grant;
  logic [IDX_W-1:0] grant_index;
  logic             grant_valid;

  lhn_rr_arb #(
      .N(N)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // Reference: the first requester at or after the pointer wins
  int pointer;
  int other_grants[N];
  int worst_wait;
  int grants_taken[N];

  function automatic int reference_winner(logic [N-1:0] requests);
    for (int offset = 0; offset < N; offset++) begin
      int candidate = (pointer + offset) % N;
      if (requests[candidate]) return candidate;
    end
    return -1;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("ERROR arb %0d at %0t: %s", N, $time, message);
    end
  endtask

  task automatic check_grant();
    int winner = reference_winner(req);
    if (grant_valid !== (winner >= 0)) begin
      fail($sformatf("grant_valid %b for req %b", grant_valid, req));
    end
    if (winner < 0) begin
      if (grant !== '0) fail($sformatf("grant %b without requests", grant));
    end else begin
      if (grant !== N'(1) << winner || int'(grant_index) != winner) begin
        fail($sformatf(
             "req %b pointer %0d: grant %b index %0d, expected %0d",
             req,
             pointer,
             grant,
             grant_index,
             winner
             ));
      end
    end
  endtask

  // Bookkeeping for a cycle whose grant is taken or not
  task automatic account(int winner);
    for (int requester = 0; requester < N; requester++) begin
      if (!req[requester] || requester == winner) begin
        other_grants[requester] = 0;
      end else if (winner >= 0) begin
        other_grants[requester]++;
        if (other_grants[requester] > worst_wait) worst_wait = other_grants[requester];
      end
    end
    if (winner >= 0) begin
      grants_taken[winner]++;
      pointer = (winner + 1) % N;
    end
  endtask

  task automatic reset_model();
    pointer = 0;
    foreach (other_grants[requester]) other_grants[requester] = 0;
  endtask

  // Every requester held and every grant taken for a number of rounds must
  // share the grants exactly.
  task automatic fairness_phase(bit random_advance);
    int shares_at_start[N];
    int minimum;
    int maximum;
    foreach (shares_at_start[requester]) shares_at_start[requester] = grants_taken[requester];
    for (int cycle = 0; cycle < FAIR_ROUNDS * N * (random_advance ? 2 : 1); cycle++) begin
      @(negedge clk);
      req = '1;
      advance = random_advance ? 1'($urandom_range(1)) : 1'b1;
      #1;
      check_grant();
      account(advance ? reference_winner(req) : -1);
    end
    minimum = grants_taken[0] - shares_at_start[0];
    maximum = minimum;
    for (int requester = 1; requester < N; requester++) begin
      int share = grants_taken[requester] - shares_at_start[requester];
      if (share < minimum) minimum = share;
      if (share > maximum) maximum = share;
    end
    if (maximum - minimum > 1 || (!random_advance && minimum != FAIR_ROUNDS)) begin
      fail($sformatf("unfair shares %0d to %0d", minimum, maximum));
    end
  endtask

  initial begin
    int request_percent;
    int advance_percent;
    int hold_percent;
    int taken;
    done = 1'b0;
    errors = 0;
    worst_wait = 0;
    foreach (grants_taken[requester]) grants_taken[requester] = 0;
    request_percent = 50;
    advance_percent = 70;
    hold_percent = 100;
    rst_n = 1'b0;
    req = '0;
    advance = 1'b0;
    reset_model();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    fairness_phase(1'b0);

    taken = -1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int winner;
      @(negedge clk);

      // Reset in mid-traffic
      if (cycle % RESET_PERIOD == RESET_PERIOD / 2) begin
        rst_n = 1'b0;
        reset_model();
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
      end

      // Traffic mix
      if (cycle % PHASE_CYCLES == 0) begin
        request_percent = $urandom_range(10, 100);
        advance_percent = $urandom_range(20, 100);
        hold_percent = ($urandom_range(3) == 0) ? 70 : 100;
      end

      // A request stays up until taken, except in phases that drop some
      for (int requester = 0; requester < N; requester++) begin
        if (req[requester] && requester != taken && $urandom_range(99) < hold_percent) continue;
        req[requester] = $urandom_range(99) < request_percent;
      end
      advance = $urandom_range(99) < advance_percent;
      #1;
      check_grant();
      winner = reference_winner(req);
      taken  = advance ? winner : -1;
      account(taken);
    end

    fairness_phase(1'b1);

    // The bound is N-1 other grants, and with all requesters busy a late
    // arrival must actually wait that long.
    if (worst_wait > N - 1) fail($sformatf("a request waited %0d grants", worst_wait));
    if (worst_wait != N - 1) fail($sformatf("worst wait %0d never reached N-1", worst_wait));
    done = 1'b1;
  end

endmodule
