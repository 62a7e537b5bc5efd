// Checker self-test. Real blocks supply legal traffic, and the plusarg
// +fault=NAME corrupts what one checker sees for one cycle, after which that
// checker must report. With +fault=none nothing may fire.

module tb_checkers;

  localparam int WIDTH = 8;
  localparam int DEPTH = 4;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int N = 4;
  localparam int IDX_W = $clog2(N);
  localparam int CYCLES = 3000;
  localparam int INJECT_AFTER = 1000;

  logic  clk;
  logic  rst_n;
  string fault;
  logic  armed;
  logic  injecting;
  int    injected_at;
  logic  stream_stalled;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Standalone handshake stream
  logic             stream_valid;
  logic             stream_ready;
  logic [WIDTH-1:0] stream_data;
  logic             seen_valid;
  logic             seen_ready;
  logic [WIDTH-1:0] seen_data;

  always_comb begin
    seen_valid = stream_valid;
    seen_ready = stream_ready;
    seen_data  = stream_data;
    if (injecting) begin
      case (fault)
        "hs_valid_drop":  seen_valid = 1'b0;
        "hs_data_change": seen_data = stream_data ^ WIDTH'(1);
        "hs_unknown":     seen_valid = 1'bx;
        default:          ;
      endcase
    end
  end

  lhn_handshake_chk #(
      .WIDTH(WIDTH)
  ) stream_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(seen_valid),
      .ready(seen_ready),
      .data (seen_data)
  );

  // FIFO
  logic               push_valid;
  logic               push_ready;
  logic [  WIDTH-1:0] push_data;
  logic               pop_valid;
  logic               pop_ready;
  logic [  WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;
  logic               seen_push_ready;
  logic               seen_pop_valid;
  logic [  WIDTH-1:0] seen_pop_data;
  logic [COUNT_W-1:0] seen_count;

  lhn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  always_comb begin
    seen_push_ready = push_ready;
    seen_pop_valid  = pop_valid;
    seen_pop_data   = pop_data;
    seen_count      = count;
    if (injecting) begin
      case (fault)
        "fifo_ready_full":  seen_push_ready = 1'b1;
        "fifo_valid_empty": seen_pop_valid = 1'b1;
        "fifo_count_range": seen_count = COUNT_W'(DEPTH + 1);
        "fifo_count_step":  seen_count = count + 1'b1;
        "fifo_order":       seen_pop_data = pop_data ^ WIDTH'(1);
        "fifo_unknown":     seen_count = 'x;
        default:            ;
      endcase
    end
  end

  lhn_fifo_chk #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) fifo_chk (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(seen_push_ready),
      .push_data (push_data),
      .pop_valid (seen_pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (seen_pop_data),
      .count     (seen_count)
  );

  // Arbiter
  logic [    N-1:0] req;
  logic             advance;
  logic [    N-1:0] grant;
  logic [IDX_W-1:0] grant_index;
  logic             grant_valid;
  logic [    N-1:0] seen_req;
  logic [    N-1:0] seen_grant;
  logic [IDX_W-1:0] seen_grant_index;
  logic             seen_grant_valid;
  logic             seen_advance;
  logic             starving;

  lhn_rr_arb #(
      .N(N)
  ) arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // A fixed-priority arbiter stands in for the starvation fault
  always_comb begin
    seen_req         = req;
    seen_grant       = grant;
    seen_grant_index = grant_index;
    seen_grant_valid = grant_valid;
    seen_advance     = advance;
    if (starving) begin
      seen_req         = '1;
      seen_grant       = N'(1);
      seen_grant_index = '0;
      seen_grant_valid = 1'b1;
      seen_advance     = 1'b1;
    end else if (injecting) begin
      case (fault)
        "arb_onehot": seen_grant = grant | {grant[N-2:0], grant[N-1]};
        "arb_outside": seen_req = req & ~grant;
        "arb_valid": seen_grant_valid = 1'b0;
        "arb_index": seen_grant_index = grant_index + 1'b1;
        default: ;
      endcase
    end
  end

  lhn_rr_arb_chk #(
      .N(N)
  ) arb_chk (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (seen_req),
      .advance    (seen_advance),
      .grant      (seen_grant),
      .grant_index(seen_grant_index),
      .grant_valid(seen_grant_valid)
  );

  // Each fault waits for a cycle where it breaks exactly the rule under test
  function automatic bit fault_applies();
    case (fault)
      "hs_valid_drop", "hs_data_change": return stream_stalled;
      "hs_unknown": return 1'b1;
      "fifo_ready_full": return int'(count) == DEPTH;
      "fifo_valid_empty": return count == '0;
      "fifo_count_range", "fifo_unknown": return 1'b1;
      "fifo_count_step": return count != '0 && int'(count) < DEPTH - 1;
      "fifo_order": return pop_valid;
      "arb_onehot", "arb_index": return grant_valid;
      "arb_outside": return grant_valid && $countones(req) > 1;
      "arb_valid": return req != '0;
      default: return 1'b0;
    endcase
  endfunction

  initial begin
    if (!$value$plusargs("fault=%s", fault)) fault = "none";
    rst_n          = 1'b0;
    armed          = 1'b0;
    injecting      = 1'b0;
    starving       = 1'b0;
    injected_at    = -1;
    stream_valid   = 1'b0;
    stream_ready   = 1'b0;
    stream_stalled = 1'b0;
    stream_data    = '0;
    push_valid     = 1'b0;
    push_data      = '0;
    pop_ready      = 1'b0;
    req            = '0;
    advance        = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      injecting = 1'b0;

      // Legal traffic, a stream offer held until taken
      stream_stalled = stream_valid && !stream_ready;
      if (!stream_stalled) begin
        stream_valid = 1'($urandom_range(1));
        stream_data  = WIDTH'($urandom);
      end
      stream_ready = $urandom_range(2) == 0;
      push_valid   = $urandom_range(99) < ((cycle / 200) % 2 == 0 ? 70 : 30);
      push_data    = WIDTH'($urandom);
      pop_ready    = $urandom_range(99) < ((cycle / 200) % 2 == 0 ? 30 : 70);
      req          = N'($urandom);
      advance      = 1'($urandom_range(1));

      if (cycle == INJECT_AFTER) armed = fault != "none";
      if (armed && fault == "arb_starve") begin
        starving    = 1'b1;
        injected_at = cycle;
        armed       = 1'b0;
      end
      if (armed) begin
        #1;
        if (fault_applies()) begin
          injecting   = 1'b1;
          injected_at = cycle;
          armed       = 1'b0;
        end
      end
    end

    if (fault != "none" && injected_at < 0) begin
      $fatal(1, "FAIL tb_checkers: fault %s never injected", fault);
    end
    $display("tb_checkers: fault %s injected at cycle %0d", fault, injected_at);
    if (fault == "none") $display("PASS tb_checkers");
    $finish;
  end

endmodule
