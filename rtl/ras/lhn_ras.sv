// RAS unit: APB4 register file, error counters and logs, interrupt, quarantine mask,
// watchdog period, patrol scrub requests, the broadcast-set table view and the sync
// unit's cancel command, occupancy, counters and error log, and the line reductions'
// counters and error log.
// The APB read word is picked in the setup phase and registered, so the access phase
// drives it from a flop and PREADY is always high. A write's word address is also
// registered in the setup phase, and the write acts at the end of the access phase.
module lhn_ras
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_ras_pkg::*;
  import lhn_sync_pkg::*;
#(
    localparam int SYNC_OCCUPANCY_W = $clog2(SYNC_WAITERS + 1)
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    output logic irq,

    // events from every unit, and the CompAck waits released by a quarantine
    input ras_src_t       [RAS_SOURCES-1:0] src_ras,
    input release_count_t                   trk_ras_release_count,

    // quarantine
    input  logic       snp_ras_quarantine_valid,
    input  agent_vec_t snp_ras_quarantine,
    output agent_vec_t ras_quarantine,

    // timeouts
    output snoop_timeout_t ras_snp_timeout,
    output logic           ras_watchdog_tick,

    // patrol scrubber
    output logic ras_dir_scrub_valid,
    output set_t ras_dir_scrub_set,
    input  logic dir_ras_scrub_ready,

    // broadcast-set table
    input  bcast_entry_t [   BCAST_SETS-1:0] dir_ras_bcast,
    input  logic                             dir_ras_global_bcast,
    output logic                             ras_dir_bcast_clear_valid,
    output logic         [BCAST_INDEX_W-1:0] ras_dir_bcast_clear_index,
    output logic                             ras_dir_global_clear,

    // sync unit
    output logic                              ras_sync_cancel_valid,
    output logic                              ras_sync_cancel_all,
    output word_addr_t                        ras_sync_cancel_addr,
    input  logic                              sync_ras_cancel_ready,
    output logic                              ras_sync_high_water_clear,
    input  sync_evt_t                         sync_ras_evt,
    input  logic                              sync_ras_err_valid,
    input  sync_err_t                         sync_ras_err,
    input  logic       [SYNC_OCCUPANCY_W-1:0] sync_ras_occupancy,
    input  logic       [SYNC_OCCUPANCY_W-1:0] sync_ras_high_water,

    // line reductions
    input logic        trk_ras_reduce_err_valid,
    input reduce_err_t trk_ras_reduce_err,
    input logic        alc_ras_reduce_err_valid,
    input reduce_err_t alc_ras_reduce_err,
    input logic        alc_ras_reduce_done
);

  localparam int QUARANTINE_BITS = QUARANTINE_REGS * 32;
  localparam int WORD_INDEX_W = APB_ADDR_W - 2;

  typedef logic [WORD_INDEX_W-1:0] word_index_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic word_index_t word_of(logic [APB_ADDR_W-1:0] offset);
    return offset[APB_ADDR_W-1:2];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // APB phases
  // PADDR holds from the setup phase through the access phase, so the write decodes
  // run from the word registered in the setup phase, which keeps the port's input
  // delay off the counters and logs. The armed flag is reset, so a write whose setup
  // phase falls in reset is dropped.
  logic               apb_setup;
  logic               apb_write;
  word_index_t        access_word;
  word_index_t        write_word_q;
  logic               write_armed_q;
  logic        [31:0] write_data;

  assign apb_setup   = apb_psel && !apb_penable;
  assign access_word = apb_paddr[APB_ADDR_W-1:2];
  assign write_data  = apb_pwdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_armed_q <= 1'b0;
    end else if (apb_setup || write_armed_q) begin
      write_armed_q <= apb_setup && apb_pwrite;
    end
  end

  always_ff @(posedge clk) begin
    if (apb_setup) begin
      write_word_q <= access_word;
    end
  end

  assign apb_write = apb_psel && apb_penable && apb_pwrite && write_armed_q;

  // Control registers
  logic                          scrub_enable_q;
  snoop_timeout_t                snoop_timeout_q;
  period_t                       scrub_interval_q;
  period_t                       watchdog_q;
  logic           [IRQ_BITS-1:0] irq_status_q;
  logic           [IRQ_BITS-1:0] irq_enable_q;
  logic           [IRQ_BITS-1:0] irq_set_r2;

  logic                          write_ctrl;
  logic                          write_snoop_timeout;
  logic                          write_scrub_interval;
  logic                          write_watchdog;
  logic                          write_irq_status;
  logic                          write_irq_enable;

  assign write_ctrl           = apb_write && write_word_q == word_of(REG_CTRL);
  assign write_snoop_timeout  = apb_write && write_word_q == word_of(REG_SNOOP_TIMEOUT);
  assign write_scrub_interval = apb_write && write_word_q == word_of(REG_SCRUB_INTERVAL);
  assign write_watchdog       = apb_write && write_word_q == word_of(REG_WATCHDOG);
  assign write_irq_status     = apb_write && write_word_q == word_of(REG_IRQ_STATUS);
  assign write_irq_enable     = apb_write && write_word_q == word_of(REG_IRQ_ENABLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_enable_q   <= 1'b0;
      snoop_timeout_q  <= SNOOP_TIMEOUT_RESET;
      scrub_interval_q <= SCRUB_INTERVAL_RESET;
      watchdog_q       <= WATCHDOG_RESET;
      irq_enable_q     <= IRQ_ENABLE_RESET;
    end else begin
      if (write_ctrl) scrub_enable_q <= write_data[0];
      if (write_snoop_timeout) snoop_timeout_q <= write_data[15:0];
      if (write_scrub_interval) scrub_interval_q <= write_data[23:0];
      if (write_watchdog) watchdog_q <= write_data[23:0];
      if (write_irq_enable) irq_enable_q <= write_data[IRQ_BITS-1:0];
    end
  end

  // An event wins over a clear of its bit in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if (write_irq_status || irq_set_r2 != '0) begin
      irq_status_q <= (irq_status_q & ~(write_irq_status ? write_data[IRQ_BITS-1:0] : '0)) |
          irq_set_r2;
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // Counters and logs
  logic  [COUNTERS-1:0] counter_clear;
  logic  [    LOGS-1:0] log_clear;
  logic  [    LOGS-1:0] log_overflow_clear;
  logic  [ COUNT_W-1:0] counter_q          [COUNTERS];
  logic  [        31:0] log_word           [    LOGS];
  line_t                axi_line_q;

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : gen_counter_clear
    assign counter_clear[counter] = apb_write && write_word_q == word_of(
        REG_COUNTER_BASE
    ) + word_index_t'(counter);
  end

  for (genvar log = 0; log < LOGS; log++) begin : gen_log_clear
    logic write_log;

    if (log == int'(LOG_RECOVERY)) begin : gen_recovery
      assign write_log = apb_write && write_word_q == word_of(REG_RECOVERY_LOG);
    end else begin : gen_other
      assign write_log = apb_write && write_word_q == word_of(REG_LOG_BASE) + word_index_t'(log);
    end

    assign log_clear[log]          = write_log && write_data[0];
    assign log_overflow_clear[log] = write_log && write_data[31];
  end

  lhn_ras_events u_events (
      .clk               (clk),
      .rst_n             (rst_n),
      .src_ras           (src_ras),
      .release_count     (trk_ras_release_count),
      .counter_clear     (counter_clear),
      .log_clear         (log_clear),
      .log_overflow_clear(log_overflow_clear),
      .counter_q         (counter_q),
      .log_word          (log_word),
      .axi_line_q        (axi_line_q),
      .irq_set_r2        (irq_set_r2)
  );

  // Quarantine mask
  // A new quarantine wins over a release of the same agent in the same cycle.
  logic [QUARANTINE_BITS-1:0] quarantine_q;
  logic [QUARANTINE_BITS-1:0] quarantine_release;
  logic [QUARANTINE_BITS-1:0] quarantine_new;

  for (genvar index = 0; index < QUARANTINE_REGS; index++) begin : gen_release
    assign quarantine_release[index*32+:32] = (apb_write && write_word_q == word_of(
        REG_QUARANTINE_BASE
    ) + word_index_t'(index)) ? write_data : '0;
  end

  assign quarantine_new = QUARANTINE_BITS'(snp_ras_quarantine_valid ? snp_ras_quarantine : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quarantine_q <= '0;
    end else if (snp_ras_quarantine_valid || quarantine_release != '0) begin
      quarantine_q <= ((quarantine_q & ~quarantine_release) | quarantine_new) &
          QUARANTINE_BITS'({AGENTS{1'b1}});
    end
  end

  assign ras_quarantine = quarantine_q[AGENTS-1:0];

  // Snoop timeout and watchdog period
  period_t watchdog_count_q;
  logic    watchdog_wrap;

  assign ras_snp_timeout = snoop_timeout_q;
  assign watchdog_wrap   = watchdog_count_q >= watchdog_q - period_t'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watchdog_count_q  <= '0;
      ras_watchdog_tick <= 1'b0;
    end else begin
      if (watchdog_q == '0 || watchdog_wrap) begin
        watchdog_count_q <= '0;
      end else begin
        watchdog_count_q <= watchdog_count_q + period_t'(1);
      end
      ras_watchdog_tick <= watchdog_q != '0 && watchdog_wrap;
    end
  end

  // Patrol scrubber
  // The interval restarts when a scrub is taken, so a scrub that waits for a free
  // slot delays the next one.
  localparam logic [SET_W-1:0] LAST_SET = SET_W'(SETS - 1);

  period_t scrub_wait_q;
  period_t scrub_interval;
  logic    scrub_due;
  logic    scrub_take;
  set_t    scrub_set_q;
  logic    scrub_pass_q;

  assign scrub_interval = scrub_interval_q < SCRUB_INTERVAL_MIN ? SCRUB_INTERVAL_MIN
                                                                : scrub_interval_q;
  assign scrub_due = scrub_wait_q >= scrub_interval - period_t'(1);
  assign scrub_take = ras_dir_scrub_valid && dir_ras_scrub_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_wait_q        <= '0;
      ras_dir_scrub_valid <= 1'b0;
      scrub_set_q         <= '0;
      scrub_pass_q        <= 1'b0;
    end else begin
      if (!scrub_enable_q || scrub_take) begin
        scrub_wait_q <= '0;
      end else if (!scrub_due) begin
        scrub_wait_q <= scrub_wait_q + period_t'(1);
      end
      ras_dir_scrub_valid <= scrub_enable_q && scrub_due && !scrub_take;
      if (scrub_take) begin
        scrub_set_q <= scrub_set_q == LAST_SET ? '0 : scrub_set_q + set_t'(1);
        if (scrub_set_q == LAST_SET) scrub_pass_q <= 1'b1;
      end
    end
  end

  assign ras_dir_scrub_set = scrub_set_q;

  // Broadcast-set clears
  logic [   BCAST_SETS-1:0] bcast_write;
  logic                     bcast_found;
  logic [   BCAST_SETS-1:0] bcast_onehot;
  logic [BCAST_INDEX_W-1:0] bcast_index;

  for (genvar entry = 0; entry < BCAST_SETS; entry++) begin : gen_bcast_write
    assign bcast_write[entry] = apb_write && !write_data[31] && write_word_q == word_of(
        REG_BCAST_BASE
    ) + word_index_t'(entry);
  end

  lhn_ffs #(
      .N(BCAST_SETS)
  ) u_bcast_ffs (
      .in    (bcast_write),
      .found (bcast_found),
      .onehot(bcast_onehot),
      .index (bcast_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_dir_bcast_clear_valid <= 1'b0;
    end else begin
      ras_dir_bcast_clear_valid <= bcast_found;
    end
  end

  // The mode clear goes to the directory unregistered, so the mode flop changes at
  // the end of the access phase and the next transfer reads the new value. A table
  // entry may stay valid until its rewrite, so its clear can wait a cycle.
  assign ras_dir_global_clear = apb_write && write_data[0] &&
      write_word_q == word_of(REG_BCAST_MODE);

  always_ff @(posedge clk) begin
    if (bcast_found) begin
      ras_dir_bcast_clear_index <= bcast_index;
    end
  end

  // Sync cancel
  // The command keeps the address and mode of its start write, so the address
  // registers may be rewritten while it waits. A start while a cancel is still in
  // progress is dropped.
  localparam int WORD_ADDR_LO_W = 32 - 3;
  localparam int WORD_ADDR_HI_W = WORD_ADDR_W - WORD_ADDR_LO_W;

  logic [WORD_ADDR_LO_W-1:0] cancel_lo_q;
  logic [WORD_ADDR_HI_W-1:0] cancel_hi_q;
  logic                      cancel_every_q;
  logic [               1:0] cancel_applying_q;
  logic                      cancel_busy;
  logic                      cancel_start;
  logic                      write_cancel;

  assign write_cancel = apb_write && write_word_q == word_of(REG_SYNC_CANCEL);
  assign cancel_busy  = ras_sync_cancel_valid || cancel_applying_q != '0;
  assign cancel_start = write_cancel && write_data[0] && !cancel_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_lo_q           <= '0;
      cancel_hi_q           <= '0;
      cancel_every_q        <= 1'b0;
      ras_sync_cancel_valid <= 1'b0;
      cancel_applying_q     <= '0;
    end else begin
      if (apb_write && write_word_q == word_of(REG_SYNC_CANCEL_LO)) begin
        cancel_lo_q <= write_data[31:3];
      end
      if (apb_write && write_word_q == word_of(REG_SYNC_CANCEL_HI)) begin
        cancel_hi_q <= write_data[WORD_ADDR_HI_W-1:0];
      end
      if (write_cancel) begin
        cancel_every_q <= write_data[1];
      end
      if (cancel_start || (ras_sync_cancel_valid && sync_ras_cancel_ready)) begin
        ras_sync_cancel_valid <= cancel_start;
      end
      // the unit removes a cancel's waiters two cycles after it takes the cancel
      cancel_applying_q <= {cancel_applying_q[0], ras_sync_cancel_valid && sync_ras_cancel_ready};
    end
  end

  always_ff @(posedge clk) begin
    if (cancel_start) begin
      ras_sync_cancel_all  <= write_data[1];
      ras_sync_cancel_addr <= {cancel_hi_q, cancel_lo_q};
    end
  end

  // A write to SYNC_OCCUPANCY restarts the high-water mark at the end of its access
  // phase, so the next transfer reads the new value.
  assign ras_sync_high_water_clear = apb_write && write_word_q == word_of(REG_SYNC_OCCUPANCY);

  // Sync counters
  logic [SYNC_COUNTERS-1:0] sync_strobe;
  logic [SYNC_COUNTERS-1:0] sync_counter_clear;
  logic [      COUNT_W-1:0] sync_counter_q     [SYNC_COUNTERS];

  assign sync_strobe = {
    sync_ras_evt.poison,
    sync_ras_evt.quarantine,
    sync_ras_evt.cancel,
    sync_ras_evt.release_error,
    sync_ras_evt.not_queued,
    sync_ras_evt.wake,
    sync_ras_evt.park
  };

  for (genvar counter = 0; counter < SYNC_COUNTERS; counter++) begin : gen_sync_counter
    assign sync_counter_clear[counter] = apb_write && write_word_q == word_of(
        REG_COUNTER_BASE
    ) + word_index_t'(SYNC_COUNTER_FIRST + counter);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sync_counter_q[counter] <= '0;
      end else if (sync_counter_clear[counter] || sync_strobe[counter]) begin
        if (sync_counter_clear[counter]) begin
          sync_counter_q[counter] <= COUNT_W'(sync_strobe[counter]);
        end else if (sync_counter_q[counter] != '1) begin
          sync_counter_q[counter] <= sync_counter_q[counter] + COUNT_W'(1);
        end
      end
    end
  end

  // Sync error log
  // It keeps the last error, and an error in the cycle of a clear is logged. Writing 1
  // to bit 0 clears the whole log, and writing 1 to bit 31 clears the overflow bit.
  logic      sync_log_valid_q;
  logic      sync_log_overflow_q;
  sync_err_t sync_log_q;
  logic      write_sync_log;
  logic      sync_log_clear;
  logic      sync_overflow_clear;

  assign write_sync_log = apb_write && write_word_q == word_of(REG_SYNC_ERR_LOG);
  assign sync_log_clear = write_sync_log && write_data[0];
  assign sync_overflow_clear = write_sync_log && write_data[31];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_log_valid_q    <= 1'b0;
      sync_log_overflow_q <= 1'b0;
      sync_log_q          <= '0;
    end else begin
      if (sync_ras_err_valid || sync_log_clear) begin
        sync_log_valid_q <= sync_ras_err_valid;
        sync_log_q       <= sync_ras_err_valid ? sync_ras_err : '0;
      end
      if (sync_ras_err_valid || sync_log_clear || sync_overflow_clear) begin
        sync_log_overflow_q <= sync_ras_err_valid && sync_log_valid_q && !sync_log_clear;
      end
    end
  end

  // Reduction counters and error log
  localparam int LINE_ADDR_LO_W = 32 - LINE_OFFSET_W;

  logic        [REDUCE_COUNTERS-1:0] reduce_counter_clear;
  logic        [        COUNT_W-1:0] reduce_counter_q      [REDUCE_COUNTERS];
  logic                              write_reduce_log;
  logic                              reduce_log_clear;
  logic                              reduce_overflow_clear;
  logic                              reduce_log_valid_q;
  logic                              reduce_log_overflow_q;
  reduce_err_t                       reduce_log_q;

  for (genvar counter = 0; counter < REDUCE_COUNTERS; counter++) begin : gen_reduce_clear
    assign reduce_counter_clear[counter] = apb_write && write_word_q == word_of(
        REG_COUNTER_BASE
    ) + word_index_t'(REDUCE_COUNTER_FIRST + counter);
  end

  assign write_reduce_log      = apb_write && write_word_q == word_of(REG_REDUCE_ERR_LOG);
  assign reduce_log_clear      = write_reduce_log && write_data[0];
  assign reduce_overflow_clear = write_reduce_log && write_data[31];

  lhn_ras_reduce u_reduce (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .trk_ras_reduce_err_valid(trk_ras_reduce_err_valid),
      .trk_ras_reduce_err      (trk_ras_reduce_err),
      .alc_ras_reduce_err_valid(alc_ras_reduce_err_valid),
      .alc_ras_reduce_err      (alc_ras_reduce_err),
      .alc_ras_reduce_done     (alc_ras_reduce_done),
      .counter_clear           (reduce_counter_clear),
      .log_clear               (reduce_log_clear),
      .log_overflow_clear      (reduce_overflow_clear),
      .counter_q               (reduce_counter_q),
      .log_valid_q             (reduce_log_valid_q),
      .log_overflow_q          (reduce_log_overflow_q),
      .log_record_q            (reduce_log_q)
  );

  // Read mux, picked in the setup phase
  // Every offset selects one source, so the words are ORed under their selects rather
  // than picked by a priority chain, which keeps the port's input delay short of it.
  logic [31:0] read_word;
  logic        read_mapped;
  logic [31:0] read_data_q;
  logic        read_error_q;

  always_comb begin
    logic [31:0] word;
    logic        hit;

    read_word = '0;
    read_mapped = 1'b0;

    // Identity and control
    word = '0;
    word[15:0] = 16'(AGENTS);
    word[23:16] = 8'(TRACKERS);
    word[31:24] = 8'(BLOCK_REVISION);
    hit = access_word == word_of(REG_ID);
    read_word |= hit ? word : '0;
    read_mapped |= hit;

    word = '0;
    word[15:0] = 16'(SETS);
    word[23:16] = 8'(WAYS);
    hit = access_word == word_of(REG_GEOMETRY);
    read_word |= hit ? word : '0;
    read_mapped |= hit;

    hit = access_word == word_of(REG_CTRL);
    read_word |= hit ? 32'(scrub_enable_q) : '0;
    read_mapped |= hit;

    hit = access_word == word_of(REG_SNOOP_TIMEOUT);
    read_word |= hit ? 32'(snoop_timeout_q) : '0;
    read_mapped |= hit;

    hit = access_word == word_of(REG_SCRUB_INTERVAL);
    read_word |= hit ? 32'(scrub_interval_q) : '0;
    read_mapped |= hit;

    hit = access_word == word_of(REG_WATCHDOG);
    read_word |= hit ? 32'(watchdog_q) : '0;
    read_mapped |= hit;

    hit = access_word == word_of(REG_IRQ_STATUS);
    read_word |= hit ? 32'(irq_status_q) : '0;
    read_mapped |= hit;

    hit = access_word == word_of(REG_IRQ_ENABLE);
    read_word |= hit ? 32'(irq_enable_q) : '0;
    read_mapped |= hit;

    // Logs and the memory error line
    for (int log = 0; log < int'(LOG_AXI) + 1; log++) begin
      hit = access_word == word_of(REG_LOG_BASE) + word_index_t'(log);
      read_word |= hit ? log_word[log] : '0;
      read_mapped |= hit;
    end

    hit = access_word == word_of(REG_RECOVERY_LOG);
    read_word |= hit ? log_word[LOG_RECOVERY] : '0;
    read_mapped |= hit;

    hit = access_word == word_of(REG_AXI_LINE_LO);
    read_word |= hit ? axi_line_q[31:0] : '0;
    read_mapped |= hit;

    hit = access_word == word_of(REG_AXI_LINE_HI);
    read_word |= hit ? 32'(axi_line_q[LINE_W-1:32]) : '0;
    read_mapped |= hit;

    // Quarantine mask
    for (int index = 0; index < QUARANTINE_REGS; index++) begin
      hit = access_word == word_of(REG_QUARANTINE_BASE) + word_index_t'(index);
      read_word |= hit ? quarantine_q[index*32+:32] : '0;
      read_mapped |= hit;
    end

    // Broadcast-set table, scrubber and broadcast mode
    for (int entry = 0; entry < BCAST_SETS; entry++) begin
      word = '0;
      word[15:0] = dir_ras_bcast[entry].disabled;
      word[26:16] = 11'(dir_ras_bcast[entry].set);
      word[31] = dir_ras_bcast[entry].valid;
      hit = access_word == word_of(REG_BCAST_BASE) + word_index_t'(entry);
      read_word |= hit ? word : '0;
      read_mapped |= hit;
    end

    word = '0;
    word[10:0] = 11'(scrub_set_q);
    word[31] = scrub_pass_q;
    hit = access_word == word_of(REG_SCRUB_STATUS);
    read_word |= hit ? word : '0;
    read_mapped |= hit;

    hit = access_word == word_of(REG_BCAST_MODE);
    read_word |= hit ? 32'(dir_ras_global_bcast) : '0;
    read_mapped |= hit;

    // Event counters
    for (int counter = 0; counter < COUNTERS; counter++) begin
      hit = access_word == word_of(REG_COUNTER_BASE) + word_index_t'(counter);
      read_word |= hit ? counter_q[counter] : '0;
      read_mapped |= hit;
    end

    // Sync unit
    hit = access_word == word_of(REG_SYNC_CANCEL_LO);
    read_word |= hit ? {cancel_lo_q, 3'b000} : '0;
    read_mapped |= hit;

    hit = access_word == word_of(REG_SYNC_CANCEL_HI);
    read_word |= hit ? 32'(cancel_hi_q) : '0;
    read_mapped |= hit;

    hit = access_word == word_of(REG_SYNC_CANCEL);
    read_word |= hit ? 32'({cancel_every_q, cancel_busy}) : '0;
    read_mapped |= hit;

    word = '0;
    word[15:0] = 16'(sync_ras_occupancy);
    word[31:16] = 16'(sync_ras_high_water);
    hit = access_word == word_of(REG_SYNC_OCCUPANCY);
    read_word |= hit ? word : '0;
    read_mapped |= hit;

    word = '0;
    word[0] = sync_log_valid_q;
    word[3:1] = sync_log_q.cause;
    word[14:8] = 7'(sync_log_q.agent);
    word[23:16] = sync_log_q.txn;
    word[31] = sync_log_overflow_q;
    hit = access_word == word_of(REG_SYNC_ERR_LOG);
    read_word |= hit ? word : '0;
    read_mapped |= hit;

    hit = access_word == word_of(REG_SYNC_ERR_ADDR_LO);
    read_word |= hit ? {sync_log_q.addr[WORD_ADDR_LO_W-1:0], 3'b000} : '0;
    read_mapped |= hit;

    hit = access_word == word_of(REG_SYNC_ERR_ADDR_HI);
    read_word |= hit ? 32'(sync_log_q.addr[WORD_ADDR_W-1:WORD_ADDR_LO_W]) : '0;
    read_mapped |= hit;

    for (int counter = 0; counter < SYNC_COUNTERS; counter++) begin
      hit = access_word == word_of(REG_COUNTER_BASE) + word_index_t'(SYNC_COUNTER_FIRST + counter);
      read_word |= hit ? sync_counter_q[counter] : '0;
      read_mapped |= hit;
    end

    // Line reductions
    word = '0;
    word[0] = reduce_log_valid_q;
    word[3:1] = reduce_log_q.cause;
    word[14:8] = 7'(reduce_log_q.agent);
    word[23:16] = reduce_log_q.txn;
    word[31] = reduce_log_overflow_q;
    hit = access_word == word_of(REG_REDUCE_ERR_LOG);
    read_word |= hit ? word : '0;
    read_mapped |= hit;

    hit = access_word == word_of(REG_REDUCE_ERR_ADDR_LO);
    read_word |= hit ? {reduce_log_q.line[LINE_ADDR_LO_W-1:0], LINE_OFFSET_W'(0)} : '0;
    read_mapped |= hit;

    hit = access_word == word_of(REG_REDUCE_ERR_ADDR_HI);
    read_word |= hit ? 32'(reduce_log_q.line[LINE_W-1:LINE_ADDR_LO_W]) : '0;
    read_mapped |= hit;

    for (int counter = 0; counter < REDUCE_COUNTERS; counter++) begin
      hit = access_word ==
          word_of(REG_COUNTER_BASE) + word_index_t'(REDUCE_COUNTER_FIRST + counter);
      read_word |= hit ? reduce_counter_q[counter] : '0;
      read_mapped |= hit;
    end
  end

  // The read register has no reset, so a read whose setup phase falls in the two
  // cycles of the reset synchronizer still returns the reset values.
  always_ff @(posedge clk) begin
    if (apb_setup) begin
      read_data_q  <= apb_pwrite ? '0 : read_word;
      read_error_q <= !read_mapped;
    end
  end

  assign apb_prdata  = read_data_q;
  assign apb_pready  = 1'b1;
  assign apb_pslverr = apb_psel && apb_penable && read_error_q;

  // PSTRB and PPROT are ignored by the register map.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_apb;
  assign unused_apb = ^{apb_pstrb, apb_pprot, apb_paddr[1:0], bcast_onehot};
  // verilator lint_on UNUSEDSIGNAL

endmodule
