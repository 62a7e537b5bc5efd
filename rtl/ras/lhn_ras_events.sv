// RAS event collector: saturating counters, first-error logs and interrupt causes.
// Source records and strobes are registered at the input (R1). In R2 every counter
// adds the strobes of its kinds over all sources, the release counter adds the
// tracker's count, and every log captures the record of the first source that
// reported its group while the log is empty.
module lhn_ras_events
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_ras_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input ras_src_t       [RAS_SOURCES-1:0] src_ras,
    input release_count_t                   release_count,

    // software clears from the register file
    input logic [COUNTERS-1:0] counter_clear,
    input logic [    LOGS-1:0] log_clear,
    input logic [    LOGS-1:0] log_overflow_clear,

    output logic  [ COUNT_W-1:0] counter_q [COUNTERS],
    output logic  [        31:0] log_word  [    LOGS],
    output line_t                axi_line_q,
    output logic  [IRQ_BITS-1:0] irq_set_r2
);

  localparam int LOG_COUNT_W = 5;

  typedef logic [INCREMENT_W-1:0] increment_t;
  typedef logic [LOG_COUNT_W-1:0] log_count_t;

  // Input register (R1)
  ras_src_t       [RAS_SOURCES-1:0] src_r1_q;
  logic           [RAS_SOURCES-1:0] valid_r1_q;
  release_count_t                   release_r1_q;

  if (RELEASE_COUNT_W > INCREMENT_W) begin : gen_release_size_check
    $error("lhn_ras_events: %0d-bit release count exceeds the %0d-bit increment",
           RELEASE_COUNT_W, INCREMENT_W);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r1_q <= '0;
    end else begin
      for (int source = 0; source < RAS_SOURCES; source++) begin
        valid_r1_q[source] <= src_ras[source].valid || (src_ras[source].count != '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int source = 0; source < RAS_SOURCES; source++) begin
      if (src_ras[source].valid || (src_ras[source].count != '0) || valid_r1_q[source]) begin
        src_r1_q[source] <= src_ras[source];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_r1_q <= '0;
    end else if (release_count != '0 || release_r1_q != '0) begin
      release_r1_q <= release_count;
    end
  end

  // Strobes of a source count only while its register holds them.
  evt_count_t count_r2[RAS_SOURCES];

  for (genvar source = 0; source < RAS_SOURCES; source++) begin : gen_strobe
    assign count_r2[source] = valid_r1_q[source] ? src_r1_q[source].count : '0;
  end

  // Counters
  for (genvar counter = 0; counter < COUNTERS; counter++) begin : gen_counter
    increment_t             increment;
    logic       [COUNT_W:0] sum;

    // No event kind feeds the release counter, which adds the tracker's count.
    if (counter == int'(CNT_QUARANTINE_RELEASE)) begin : gen_release
      assign increment = increment_t'(release_r1_q);
    end else begin : gen_kinds
      localparam evt_count_t MASK = counter_mask(counter);

      always_comb begin
        increment = '0;
        for (int source = 0; source < RAS_SOURCES; source++) begin
          for (int kind = 0; kind < EVT_KINDS; kind++) begin
            if (MASK[kind]) begin
              increment = increment + increment_t'(count_r2[source][kind]);
            end
          end
        end
      end
    end

    // A clear in the same cycle restarts from the events of that cycle. The clear picks
    // after the adder, because it comes from the register port late in the cycle.
    assign sum = {1'b0, counter_q[counter]} + (COUNT_W + 1)'(increment);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_q[counter] <= '0;
      end else if (counter_clear[counter] || increment != '0) begin
        if (counter_clear[counter]) begin
          counter_q[counter] <= COUNT_W'(increment);
        end else begin
          counter_q[counter] <= sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
        end
      end
    end
  end

  // Interrupt causes
  for (genvar irq = 0; irq < IRQ_BITS; irq++) begin : gen_irq
    localparam evt_count_t MASK = irq_mask(irq);

    always_comb begin
      irq_set_r2[irq] = 1'b0;
      for (int source = 0; source < RAS_SOURCES; source++) begin
        irq_set_r2[irq] |= |(count_r2[source] & MASK);
      end
    end
  end

  // Logs
  logic [LOGS-1:0] log_valid_q;
  logic [LOGS-1:0] log_overflow_q;
  logic [30:1] log_fields_q[LOGS];

  for (genvar log = 0; log < LOGS; log++) begin : gen_log
    localparam evt_count_t MASK = log_mask(log);

    log_count_t events;
    logic       record_found;
    evt_t       record;
    logic       armed;
    logic       capture;
    logic       overflow_set;

    // The first source whose record belongs to the group is captured.
    always_comb begin
      events       = '0;
      record_found = 1'b0;
      record       = '0;
      for (int source = RAS_SOURCES - 1; source >= 0; source--) begin
        for (int kind = 0; kind < EVT_KINDS; kind++) begin
          if (MASK[kind]) begin
            events = events + log_count_t'(count_r2[source][kind]);
          end
        end
        if (valid_r1_q[source] && src_r1_q[source].valid && kind_log(
                src_r1_q[source].evt.kind
            ) == log_e'(log) && (src_r1_q[source].count &
                                 (evt_count_t'(1) << src_r1_q[source].evt.kind)) != '0) begin
          record_found = 1'b1;
          record       = src_r1_q[source].evt;
        end
      end
    end

    // An event that cannot be captured sets the overflow bit: one that comes while
    // the log is valid, a second one in the capturing cycle, or one without its record.
    assign armed = !log_valid_q[log] || log_clear[log];
    assign capture = armed && record_found;
    assign overflow_set = (events != '0) && (!armed || events > log_count_t'(1) || !record_found);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        log_valid_q[log]    <= 1'b0;
        log_overflow_q[log] <= 1'b0;
      end else begin
        if (log_clear[log] || capture) begin
          log_valid_q[log] <= capture;
        end
        if (log_clear[log] || log_overflow_clear[log] || overflow_set) begin
          log_overflow_q[log] <= overflow_set;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        log_fields_q[log] <= '0;
      end else if (capture || log_clear[log]) begin
        log_fields_q[log] <= capture ? log_fields(record) : '0;
      end
    end

    assign log_word[log] = {log_overflow_q[log], log_fields_q[log], log_valid_q[log]};

    if (log == int'(LOG_AXI)) begin : gen_axi_line
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          axi_line_q <= '0;
        end else if (capture || log_clear[log]) begin
          axi_line_q <= capture ? record.line : '0;
        end
      end
    end
  end

endmodule
