// Reduction error log and counters of the RAS unit.
// The two error ports and the done strobe are registered first (R1), as the other
// event sources are, and in R2 the counters add them and the log takes the first
// record after a clear. When both error ports fire in one cycle the tracker's record
// is taken and the line cache's one only sets overflow, as in the other logs.
module lhn_ras_reduce
  import lhn_pkg::*;
  import lhn_ras_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        trk_ras_reduce_err_valid,
    input reduce_err_t trk_ras_reduce_err,
    input logic        alc_ras_reduce_err_valid,
    input reduce_err_t alc_ras_reduce_err,
    input logic        alc_ras_reduce_done,

    // software clears from the register file
    input logic [REDUCE_COUNTERS-1:0] counter_clear,
    input logic                       log_clear,
    input logic                       log_overflow_clear,

    output logic        [COUNT_W-1:0] counter_q     [REDUCE_COUNTERS],
    output logic                      log_valid_q,
    output logic                      log_overflow_q,
    output reduce_err_t               log_record_q
);

  localparam int STEP_W = 2;

  typedef logic [STEP_W-1:0] step_t;

  // Input register (R1)
  logic        trk_valid_r1_q;
  logic        alc_valid_r1_q;
  logic        done_r1_q;
  reduce_err_t trk_err_r1_q;
  reduce_err_t alc_err_r1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_valid_r1_q <= 1'b0;
      alc_valid_r1_q <= 1'b0;
      done_r1_q      <= 1'b0;
    end else begin
      trk_valid_r1_q <= trk_ras_reduce_err_valid;
      alc_valid_r1_q <= alc_ras_reduce_err_valid;
      done_r1_q      <= alc_ras_reduce_done;
    end
  end

  always_ff @(posedge clk) begin
    if (trk_ras_reduce_err_valid) begin
      trk_err_r1_q <= trk_ras_reduce_err;
    end
    if (alc_ras_reduce_err_valid) begin
      alc_err_r1_q <= alc_ras_reduce_err;
    end
  end

  // Counters
  step_t increment[REDUCE_COUNTERS];

  assign increment[REDUCE_CNT_DONE]  = step_t'(done_r1_q);
  assign increment[REDUCE_CNT_ERROR] = step_t'(trk_valid_r1_q) + step_t'(alc_valid_r1_q);

  for (genvar counter = 0; counter < REDUCE_COUNTERS; counter++) begin : gen_counter
    logic [COUNT_W:0] sum;

    // A clear restarts the count from the events of its own cycle.
    assign sum = {1'b0, counter_q[counter]} + (COUNT_W + 1)'(increment[counter]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_q[counter] <= '0;
      end else if (counter_clear[counter] || increment[counter] != '0) begin
        if (counter_clear[counter]) begin
          counter_q[counter] <= COUNT_W'(increment[counter]);
        end else begin
          counter_q[counter] <= sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
        end
      end
    end
  end

  // Error log
  // An error in the cycle of a clear of bit 0 is captured, so the clear never hides it.
  logic        armed;
  logic        capture;
  logic        overflow_set;
  reduce_err_t record;

  assign armed = !log_valid_q || log_clear;
  assign capture = armed && (trk_valid_r1_q || alc_valid_r1_q);
  assign overflow_set = (trk_valid_r1_q || alc_valid_r1_q) &&
      (!armed || (trk_valid_r1_q && alc_valid_r1_q));
  assign record = trk_valid_r1_q ? trk_err_r1_q : alc_err_r1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_q    <= 1'b0;
      log_overflow_q <= 1'b0;
      log_record_q   <= '0;
    end else begin
      if (log_clear || capture) begin
        log_valid_q  <= capture;
        log_record_q <= capture ? record : '0;
      end
      if (log_clear || log_overflow_clear || overflow_set) begin
        log_overflow_q <= overflow_set;
      end
    end
  end

endmodule
