// SECDED check and correction of one directory row read from the RAM.
// Every entry and the pLRU field are decoded in parallel. A way with an
// uncorrectable error is marked bad, and an uncorrectable pLRU field restarts
// from its reset value. The report keeps the most severe finding: an entry
// uncorrectable error (lowest way), then the pLRU field uncorrectable, then an
// entry correctable error (lowest way), then the pLRU field correctable.

module lhn_dir_ecc
  import lhn_pkg::*;
  import lhn_dir_pkg::*;
(
    input  dir_ram_row_t    ram_row,
    output dir_row_t        row,
    output logic            fixed,
    output dir_ecc_report_t report
);

  if (ENTRY_CHECK_W > SYNDROME_W || PLRU_CHECK_W > SYNDROME_W) begin : gen_width_check
    $error("lhn_dir_ecc: syndrome does not fit the event field");
  end

  logic     [ENTRY_CHECK_W-1:0] entry_syndrome      [WAYS];
  way_vec_t                     entry_correctable;
  way_vec_t                     entry_uncorrectable;

  // Entries
  for (genvar way = 0; way < WAYS; way++) begin : gen_way
    lhn_secded_dec #(
        .DATA_W(ENTRY_W)
    ) u_dec (
        .data               (ram_row.ways[way].entry),
        .check              (ram_row.ways[way].check),
        .data_corrected     (row.ways[way]),
        .syndrome           (entry_syndrome[way]),
        .error_correctable  (entry_correctable[way]),
        .error_uncorrectable(entry_uncorrectable[way])
    );
  end

  assign row.bad = entry_uncorrectable;

  // pLRU field
  plru_t                    plru_corrected;
  logic  [PLRU_CHECK_W-1:0] plru_syndrome;
  logic                     plru_correctable;
  logic                     plru_uncorrectable;

  lhn_secded_dec #(
      .DATA_W(PLRU_W)
  ) u_plru_dec (
      .data               (ram_row.plru),
      .check              (ram_row.plru_check),
      .data_corrected     (plru_corrected),
      .syndrome           (plru_syndrome),
      .error_correctable  (plru_correctable),
      .error_uncorrectable(plru_uncorrectable)
  );

  assign row.plru = plru_uncorrectable ? '0 : plru_corrected;

  assign fixed = |entry_correctable || plru_correctable || plru_uncorrectable;

  // Most severe finding
  logic     uncorrectable_found;
  way_vec_t uncorrectable_onehot;
  way_t     uncorrectable_way;
  logic     correctable_found;
  way_vec_t correctable_onehot;
  way_t     correctable_way;

  lhn_ffs #(
      .N(WAYS)
  ) u_uncorrectable_first (
      .in    (entry_uncorrectable),
      .found (uncorrectable_found),
      .onehot(uncorrectable_onehot),
      .index (uncorrectable_way)
  );

  lhn_ffs #(
      .N(WAYS)
  ) u_correctable_first (
      .in    (entry_correctable),
      .found (correctable_found),
      .onehot(correctable_onehot),
      .index (correctable_way)
  );

  function automatic syndrome_t pick_syndrome(way_vec_t onehot,
                                              logic [ENTRY_CHECK_W-1:0] syndromes[WAYS]);
    syndrome_t picked;
    picked = '0;
    for (int way = 0; way < WAYS; way++) begin
      if (onehot[way]) begin
        picked |= syndrome_t'(syndromes[way]);
      end
    end
    return picked;
  endfunction

  always_comb begin
    report = '0;
    if (uncorrectable_found) begin
      report.valid = 1'b1;
      report.uncorrectable = 1'b1;
      report.way = uncorrectable_way;
      report.syndrome = pick_syndrome(uncorrectable_onehot, entry_syndrome);
    end else if (plru_uncorrectable) begin
      report.valid = 1'b1;
      report.uncorrectable = 1'b1;
      report.plru = 1'b1;
      report.syndrome = syndrome_t'(plru_syndrome);
    end else if (correctable_found) begin
      report.valid = 1'b1;
      report.way = correctable_way;
      report.syndrome = pick_syndrome(correctable_onehot, entry_syndrome);
    end else if (plru_correctable) begin
      report.valid = 1'b1;
      report.plru = 1'b1;
      report.syndrome = syndrome_t'(plru_syndrome);
    end
  end

endmodule
