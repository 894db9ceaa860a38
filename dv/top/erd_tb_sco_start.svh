// Cold start at a large sampling clock offset, every output symbol checked

bit seed_watch_stop;
real seed_ppm;

function automatic real true_ratio_ppm();
  return (1.0 / (1.0 + stimulus.param["sco_ppm"] * 1e-6) - 1.0) * 1e6;
endfunction

// The first nonzero SCO_EST of the acquisition is the seed from the integer windows. The
// refinement comes only after the two pilot-phase windows, so 16 reads a period catch the seed.
task automatic watch_seed();
  logic [31:0] data;
  seed_ppm = 0.0;
  while (!seed_watch_stop) begin
    cycles(symbol_cycles() / 16);
    read_register(REG_SCO_EST, data);
    if (data != 0) begin
      seed_ppm = real'($signed(data)) / 1073.741824;
      break;
    end
  end
endtask

task automatic test_sco_start();
  int min_symbols = plusarg_int("MIN_SYMBOLS", 8);
  int first_symbols = plusarg_int("FIRST_SYMBOLS", 8);
  real margin = plusarg_real("MER_MARGIN", 1.0);
  real bound = plusarg_real("PULL_IN_PPM", 0.0);
  real bound_from = real'(plusarg_int("PULL_IN_FROM", 0));
  bit every_symbol = $test$plusargs("EVERY_SYMBOL");
  bit expect_batch = $test$plusargs("EXPECT_BATCH");
  int rejected;
  int updates;
  logic [31:0] detect;
  real worst_first;
  real mer;
  real genie_mer;
  int count;
  bit reached;
  longint unsigned track_cycle;
  logic [31:0] data;

  firmware.configure(stimulus);
  configure_tracking();
  firmware.commit();
  firmware.enable();
  start_stream();
  fork
    watch_seed();
  join_none
  wait_state(ACQ_TRACK, ACQ_LOCKED, max_cycles, reached);
  expect_that(reached, "tracking never reached");
  if (!reached) return;
  track_cycle = cycle;
  seed_watch_stop = 1;
  if (bound > 0.0) start_sco_watch();
  read_register(REG_SCO_EST, data);
  if (seed_ppm == 0.0) figures.push_back("no SCO seed seen before tracking");
  else
    figures.push_back($sformatf(
                      "SCO_EST %.2f ppm from the true ratio when the seed is loaded, %.2f ppm when tracking starts",
                      seed_ppm - true_ratio_ppm(),
                      real'($signed(data)) / 1073.741824 - true_ratio_ppm()
                      ));

  // Run to the end of the stimulus, the last symbols through pass 2
  while (driver.running) @(posedge clk);
  cycles(4 * symbol_cycles());
  read_register(REG_SCO_EST, data);
  if (bound > 0.0) begin
    stop_sco_watch();
    check_pull_in(bound_from, 1e9, bound);
  end

  // The run reaches past the first batch update
  if (expect_batch) begin
    read_sco_batch(rejected, updates);
    read_register(REG_DETECT, detect);
    figures.push_back($sformatf(
                      "%0d batch updates and %0d rejected batches in the run, DETECT.SCO_BATCH %0d",
                      updates,
                      rejected,
                      detect[DETECT_SCO_BATCH]
                      ));
    expect_that(updates > 0 && detect[DETECT_SCO_BATCH], "no batch update in the run");
  end

  // Every output symbol must match its transmitted symbol
  expect_that(scoreboard.checked >= min_symbols, $sformatf(
              "%0d symbols out, at least %0d expected", scoreboard.checked, min_symbols));
  expect_that(scoreboard.unmatched == 0, $sformatf(
              "%0d output symbols match no transmitted symbol", scoreboard.unmatched));
  expect_that(scoreboard.gap_flags >= 1, "first output symbol without GAP");
  if (scoreboard.checked == 0) return;

  // MER over every output symbol from the first one
  scoreboard.mer_from(0.0, mer, genie_mer, count);
  expect_that(mer >= genie_mer - margin, $sformatf(
              "MER %.2f dB over every output symbol, more than %.1f dB below the genie (%.2f dB)",
              mer,
              margin,
              genie_mer
              ));

  // Each of the first symbols on its own, or every one
  check_first_symbols(first_symbols, plusarg_real("SYMBOL_MARGIN", margin), worst_first);
  if (every_symbol) judge_every_symbol(plusarg_real("SYMBOL_MARGIN", margin));

  figures.push_back($sformatf(
                    "%0d symbols out, the first is sent symbol %0d, %.1f symbol periods after tracking started",
                    scoreboard.checked,
                    scoreboard.results[0].tx_index,
                    real'(scoreboard.results[0].first_cycle - track_cycle) / real'(symbol_cycles())
                    ));
  figures.push_back($sformatf(
                    "MER %.2f dB, genie %.2f dB over every output symbol, first %0d at worst %.2f dB from the genie",
                    mer,
                    genie_mer,
                    first_symbols,
                    worst_first
                    ));
  figures.push_back($sformatf("SCO_EST %.2f ppm at the end", real'($signed(data)) / 1073.741824));
endtask
