// SCO loop word over the residual window and the pull-in bound, across loss of lock and a
// guard change

localparam logic [APB_AW-1:0] SCO_BATCH_ADDRESS = 12'h10C;
localparam int DETECT_SCO_BATCH = 6;
localparam int DETECT_SCO_STEADY = 7;
localparam int SCO_SATURATION = 322_123;

// SCO_EST reads, in symbol periods after the start of tracking
real sco_read_period[$];
real sco_read_error[$];
bit sco_read_batch[$];
longint unsigned sco_track_cycle;
bit sco_watch_stop;

function automatic real sco_ppm(logic [31:0] word);
  return real'($signed(word)) / (2.0 ** 30) * 1e6;
endfunction

function automatic real magnitude(real value);
  return value < 0.0 ? -value : value;
endfunction

function automatic real tracking_periods();
  return real'(cycle - sco_track_cycle) / real'(symbol_cycles());
endfunction

// Several reads a period, so that no loop word that stands for a symbol period is missed
task automatic watch_sco(int reads_per_period);
  logic [31:0] data;
  logic [31:0] detect;
  while (!sco_watch_stop) begin
    read_register(REG_SCO_EST, data);
    read_register(REG_DETECT, detect);
    sco_read_period.push_back(tracking_periods());
    sco_read_error.push_back(sco_ppm(data) - true_ratio_ppm());
    sco_read_batch.push_back(detect[DETECT_SCO_BATCH]);
    expect_that($signed(data) <= SCO_SATURATION && $signed(data) >= -SCO_SATURATION, $sformatf(
                "SCO_EST %0d beyond the 300 ppm saturation", $signed(data)));
    if ($test$plusargs("SCO_TRACE"))
      tb_note($sformatf(
              "%.2f periods into tracking: SCO_EST %.3f ppm from the truth, batch-driven %0d",
              sco_read_period[$],
              sco_read_error[$],
              detect[DETECT_SCO_BATCH]
              ));
    cycles(symbol_cycles() / reads_per_period);
  end
endtask

task automatic start_sco_watch();
  sco_track_cycle = cycle;
  sco_watch_stop  = 0;
  fork
    watch_sco(2);
  join_none
endtask

task automatic stop_sco_watch();
  sco_watch_stop = 1;
  cycles(symbol_cycles() / 2 + 16);
endtask

task automatic wait_tracking_periods(real periods);
  while (driver.running && tracking_periods() < periods) cycles(64);
endtask

// Pull-in bound on every read in a span of symbol periods
function automatic void check_pull_in(real from_period, real to_period, real bound);
  real worst = 0.0;
  real worst_at = -1.0;
  real last = from_period;
  int  reads = 0;
  expect_that(bound > 0.0, "no pull-in bound given");
  foreach (sco_read_error[i]) begin
    if (sco_read_period[i] < from_period || sco_read_period[i] > to_period) continue;
    reads++;
    last = sco_read_period[i];
    if (magnitude(sco_read_error[i]) > worst) begin
      worst = magnitude(sco_read_error[i]);
      worst_at = sco_read_period[i];
    end
  end
  figures.push_back($sformatf(
                    "pull-in: |SCO_EST - truth| at most %.2f ppm (at %.1f periods) over %0d reads from %.1f to %.1f periods after the start of tracking, bound %.1f ppm",
                    worst,
                    worst_at,
                    reads,
                    from_period,
                    last,
                    bound
                    ));
  expect_that(reads > 0, $sformatf(
              "no SCO_EST read from %.1f periods of tracking to %0s",
              from_period,
              to_period < 1e8 ? $sformatf(
                  "%.1f", to_period
              ) : "the end of the run"
              ));
  expect_that(worst <= bound, $sformatf(
              "SCO_EST %.2f ppm from the truth %.1f periods into tracking, pull-in bound %.1f",
              worst,
              worst_at,
              bound
              ));
endfunction

// RMS of SCO_EST against the truth over the window. A discarded batch leaves the word as it
// was, so its symbols count with the held value.
function automatic void check_residual(real start, real length, real limit, bit full);
  real sum = 0.0;
  real square_sum = 0.0;
  real worst = 0.0;
  real rms = 0.0;
  int  reads = 0;
  int  fit_reads = 0;
  foreach (sco_read_error[i]) begin
    if (sco_read_period[i] < start || sco_read_period[i] >= start + length) continue;
    reads++;
    sum += sco_read_error[i];
    square_sum += sco_read_error[i] ** 2;
    if (magnitude(sco_read_error[i]) > worst) worst = magnitude(sco_read_error[i]);
    if (!sco_read_batch[i]) fit_reads++;
  end
  if (reads > 0) rms = $sqrt(square_sum / reads);
  figures.push_back($sformatf(
                    "SCO residual %.3f ppm RMS over the window of %0d symbols from %0d after the start of tracking (%0d reads, mean %.3f, worst %.3f, %0d reads not batch-driven, true %.1f ppm), limit %.1f",
                    rms,
                    int'(length),
                    int'(start),
                    reads,
                    reads > 0 ? sum / reads : 0.0,
                    worst,
                    fit_reads,
                    stimulus.param["sco_ppm"],
                    limit
                    ));
  expect_that(reads > 0, $sformatf(
              "empty residual window (%0d symbols from %0d after the start of tracking)",
              int'(length),
              int'(start)
              ));
  expect_that(full, "stimulus ended inside the residual window");
  if (reads > 0)
    expect_that(rms <= limit, $sformatf("SCO residual %.3f ppm RMS, limit %.1f", rms, limit));
endfunction

// Every output symbol within the margin of the genie, except those sent in a span of input
// lines around an event
function automatic void judge_every_symbol(real margin, int unsigned skip_from = 0,
                                           int unsigned skip_to = 0);
  real worst = 100.0;
  int  judged = 0;
  int  poor = 0;
  int  first_poor = -1;
  int  below_1db = 0;
  foreach (scoreboard.results[i]) begin
    int  position = stimulus.find(scoreboard.results[i].tx_index);
    real line = position < 0 ? 0.0 : 2.0 * stimulus.symbols[position].boundary;
    real shortfall = scoreboard.results[i].mer - scoreboard.results[i].genie_mer;
    if (skip_to > skip_from && line >= real'(skip_from) && line < real'(skip_to)) continue;
    judged++;
    if (shortfall < worst) worst = shortfall;
    if (shortfall < -1.0) below_1db++;
    if (shortfall < -margin) begin
      poor++;
      if (first_poor < 0) first_poor = i;
    end
  end
  figures.push_back($sformatf(
                    "%0d output symbols, %0d judged one by one against %.1f dB, %0d unmatched, worst %.2f dB from the genie, %0d more than 1 dB below it",
                    scoreboard.checked,
                    judged,
                    margin,
                    scoreboard.unmatched,
                    judged > 0 ? worst : 0.0,
                    below_1db
                    ));
  expect_that(judged > 0, "no output symbol judged");
  expect_that(scoreboard.unmatched == 0, $sformatf(
              "%0d output symbols match no transmitted symbol", scoreboard.unmatched));
  expect_that(scoreboard.gap_flags >= 1, "first output symbol without GAP");
  if (first_poor >= 0)
    expect_that(0, $sformatf(
                "%0d output symbols more than %.1f dB below the genie, the first sent symbol %0d at %.2f dB against %.2f",
                poor,
                margin,
                scoreboard.results[first_poor].tx_index,
                scoreboard.results[first_poor].mer,
                scoreboard.results[first_poor].genie_mer
                ));
endfunction

task automatic read_sco_batch(output int rejected, output int updates);
  logic [31:0] data;
  read_register(SCO_BATCH_ADDRESS, data);
  rejected = int'(data[15:0]);
  updates  = int'(data[31:16]);
endtask

// Sampling-clock tracking: the residual over the specification's window, the pull-in bound on
// every read from the start of tracking, and every output symbol against its transmitted one
task automatic test_sco();
  int start = plusarg_int("WINDOW_START", -1);
  int length = plusarg_int("WINDOW_SYMBOLS", 0);
  real limit = plusarg_real("SCO_LIMIT_PPM", 2.0);
  real bound = plusarg_real("PULL_IN_PPM", 0.0);
  real bound_from = real'(plusarg_int("PULL_IN_FROM", 0));
  real margin = plusarg_real("MER_MARGIN", 1.0);
  int min_symbols = plusarg_int("MIN_SYMBOLS", 8);
  int rejected_start = 0;
  int updates_start = 0;
  int rejected_end = 0;
  int updates_end = 0;
  bit opened = 0;
  bit full = 0;
  int slips;
  bit reached;
  logic [31:0] detect;

  expect_that(start >= 0 && length > 0, "no residual window given");
  if (start < 0 || length <= 0) return;
  tb_note($sformatf(
          "residual window: %0d symbol periods from %0d after the start of tracking", length, start
          ));
  firmware.configure(stimulus);
  configure_tracking();
  firmware.commit();
  firmware.enable();
  start_stream();
  wait_state(ACQ_TRACK, ACQ_LOCKED, max_cycles, reached);
  expect_that(reached, "tracking never reached");
  if (!reached) return;
  start_sco_watch();

  // Batch counts at both ends of the window
  wait_tracking_periods(real'(start));
  if (driver.running) begin
    opened = 1;
    read_sco_batch(rejected_start, updates_start);
  end
  wait_tracking_periods(real'(start + length));
  full = driver.running;
  read_sco_batch(rejected_end, updates_end);
  read_register(REG_DETECT, detect);
  stop_sco_watch();
  driver.stop();
  read_count(8, slips);

  check_residual(real'(start), real'(length), limit, full);
  check_pull_in(bound_from, real'(start + length), bound);
  figures.push_back($sformatf(
                    "in the window: %0d batch updates, %0d rejected batches, DETECT.SCO_BATCH %0d and SCO_STEADY %0d at its end, %0d slips",
                    updates_end - updates_start,
                    rejected_end - rejected_start,
                    detect[DETECT_SCO_BATCH],
                    detect[DETECT_SCO_STEADY],
                    slips
                    ));
  expect_that(opened && updates_end > updates_start, "no batch update in the residual window");
  expect_that(detect[DETECT_SCO_BATCH], "SCO_EST not batch-driven at the end of the window");

  expect_that(scoreboard.checked >= min_symbols, $sformatf(
              "%0d symbols out, at least %0d expected", scoreboard.checked, min_symbols));
  judge_every_symbol(plusarg_real("SYMBOL_MARGIN", margin));
  figures.push_back(scoreboard.mer_summary());
endtask

// Short pull-in: the bound on every read until the first batch update, which must come by a
// given symbol period of tracking
task automatic test_sco_pull_in();
  int first_by = plusarg_int("FIRST_BATCH_BY", 0);
  real bound = plusarg_real("PULL_IN_PPM", 0.0);
  real bound_from = real'(plusarg_int("PULL_IN_FROM", 0));
  real margin = plusarg_real("MER_MARGIN", 1.0);
  int rejected = 0;
  int updates = 0;
  real first_at = -1.0;
  bit reached;
  logic [31:0] data;
  logic [31:0] detect;

  expect_that(first_by > 0, "no period given for the first batch update");
  if (first_by <= 0) return;
  tb_note($sformatf(
          "pull-in window: symbol periods %0d to the first batch update, at the latest %0d, after the start of tracking",
          int'(bound_from),
          first_by
          ));
  firmware.configure(stimulus);
  configure_tracking();
  firmware.commit();
  firmware.enable();
  start_stream();
  wait_state(ACQ_TRACK, ACQ_LOCKED, max_cycles, reached);
  expect_that(reached, "tracking never reached");
  if (!reached) return;
  start_sco_watch();

  // The first batch update, seen in the count
  while (driver.running && tracking_periods() < real'(first_by) && updates == 0) begin
    cycles(symbol_cycles() / 4);
    read_sco_batch(rejected, updates);
  end
  if (updates > 0) first_at = tracking_periods();
  wait_tracking_periods(tracking_periods() + 2.0);
  read_register(REG_DETECT, detect);
  read_register(REG_SCO_EST, data);
  stop_sco_watch();
  driver.stop();

  figures.push_back($sformatf(
                    "first batch update %0s after the start of tracking (latest %0d), %0d rejected batches before it, then SCO_EST %.2f ppm from the truth, DETECT.SCO_BATCH %0d",
                    first_at < 0.0 ? "not seen" : $sformatf(
                        "%.2f periods", first_at
                    ),
                    first_by,
                    rejected,
                    sco_ppm(
                        data
                    ) - true_ratio_ppm(),
                    detect[DETECT_SCO_BATCH]
                    ));
  expect_that(updates > 0, $sformatf(
              "no batch update by %0d periods after the start of tracking", first_by));
  expect_that(updates == 0 || detect[DETECT_SCO_BATCH],
              "DETECT.SCO_BATCH clear after the first batch update");
  check_pull_in(bound_from, first_at < 0.0 ? real'(first_by) : first_at + 2.0, bound);
  judge_every_symbol(plusarg_real("SYMBOL_MARGIN", margin));
  figures.push_back(scoreboard.mer_summary());
endtask

// A converged loop word across loss of lock in a deep fade, or across a guard change of the
// transmitter in automatic mode. It must be kept through the cold acquisition that follows,
// with its batch-driven status, and no seed may replace it.
task automatic test_sco_keep();
  bit fade = stimulus.param["fade_sample"] >= 0.0;
  int unsigned event_line = fade ? int'(stimulus.param["fade_sample"]) :
      int'(stimulus.param["switch_sample"]);
  int unsigned event_end = fade ? int'(stimulus.param["fade_end_sample"]) : event_line;
  int event_at = plusarg_int("EVENT_AFTER", 0);
  real bound = plusarg_real("PULL_IN_PPM", 0.0);
  real keep_limit = plusarg_real("KEEP_PPM", 0.0);
  real margin = plusarg_real("MER_MARGIN", 1.0);
  int unsigned period = symbol_samples();
  real before_error = 0.0;
  bit before_batch = 0;
  bit before_steady = 0;
  real left_error = 0.0;
  real acquisition_worst = 0.0;
  bit acquisition_batch = 1;
  int acquisition_reads = 0;
  real back_error = 0.0;
  real back_period = -1.0;
  bit back_batch = 0;
  bit back_steady = 0;
  int rejected_back = 0;
  int updates_back = 0;
  bit left = 0;
  bit back = 0;
  string what = fade ? "fade" : "guard change";
  real event_period;
  int losses;
  int changes;
  int rejected;
  int updates;
  bit reached;
  logic [31:0] data;
  logic [31:0] detect;
  logic [31:0] status;

  expect_that(event_line > 0, "case has neither a fade nor a guard change");
  expect_that(bound > 0.0 && keep_limit > 0.0, "no pull-in bound or keep limit given");
  if (event_line == 0) return;
  firmware.configure(stimulus);
  if (!fade)
    firmware.set_mode(int'(stimulus.param["mode"]), int'(stimulus.param["guard"]),
                      int'(stimulus.param["bw"]), 1);
  configure_tracking();
  firmware.commit();
  firmware.enable();
  start_stream();
  wait_state(ACQ_TRACK, ACQ_LOCKED, max_cycles, reached);
  expect_that(reached, "tracking never reached");
  if (!reached) return;
  start_sco_watch();

  // The word just ahead of the event
  while (driver.running && driver.sent + period / 4 < event_line) cycles(64);
  read_register(REG_SCO_EST, data);
  read_register(REG_DETECT, detect);
  event_period  = tracking_periods();
  before_error  = sco_ppm(data) - true_ratio_ppm();
  before_batch  = detect[DETECT_SCO_BATCH];
  before_steady = detect[DETECT_SCO_STEADY];
  figures.push_back($sformatf(
                    "before the %0s, %.1f periods into tracking: SCO_EST %.2f ppm from the truth, DETECT.SCO_BATCH %0d, SCO_STEADY %0d",
                    what,
                    event_period,
                    before_error,
                    before_batch,
                    before_steady
                    ));
  expect_that(
      event_period >= real'(event_at), $sformatf(
      "event %.1f periods into tracking, the case must give at least %0d", event_period, event_at));
  expect_that(before_batch, "no batch-driven loop word before the event");
  expect_that(before_steady, "SCO loop not in its steady gear before the event");
  expect_that(
      magnitude(before_error) <= bound, $sformatf(
      "SCO_EST %.2f ppm from the truth before the event, pull-in bound %.1f", before_error, bound));

  // From the event through the cold acquisition back into tracking, 16 reads a period. The
  // word is judged against its last read in tracking, so a clear or a seed at the moment lock
  // is lost counts as a move.
  left_error = before_error;
  while (driver.running && !back) begin
    bit  tracking;
    real error;
    cycles(symbol_cycles() / 16);
    firmware.read_status(status);
    read_register(REG_SCO_EST, data);
    read_register(REG_DETECT, detect);
    tracking = int'(status[11:8]) inside {ACQ_TRACK, ACQ_LOCKED};
    error = sco_ppm(data) - true_ratio_ppm();
    if (!left && tracking) left_error = error;
    if (!left && !tracking) left = 1;
    if (left) begin
      acquisition_reads++;
      if (magnitude(error - left_error) > acquisition_worst)
        acquisition_worst = magnitude(error - left_error);
      acquisition_batch &= detect[DETECT_SCO_BATCH];
      if (tracking) begin
        back = 1;
        back_error = error;
        back_period = tracking_periods();
        back_batch = detect[DETECT_SCO_BATCH];
        back_steady = detect[DETECT_SCO_STEADY];
        read_sco_batch(rejected_back, updates_back);
      end
    end
  end

  // Let the loop run on, then stop
  while (driver.running) cycles(64);
  cycles(4 * symbol_cycles());
  stop_sco_watch();
  read_count(1, losses);
  read_count(5, changes);
  read_sco_batch(rejected, updates);

  figures.push_back($sformatf(
                    "LOCK_LOST %0d, MODE_CHANGE %0d; tracking left with SCO_EST %.2f ppm from the truth, moved at most %.4f ppm over %0d reads of the acquisition, batch-driven throughout %0d",
                    losses,
                    changes,
                    left_error,
                    acquisition_worst,
                    acquisition_reads,
                    acquisition_batch
                    ));
  figures.push_back($sformatf(
                    "back in tracking %.1f periods after the first start: SCO_EST %.2f ppm from the truth, DETECT.SCO_BATCH %0d, SCO_STEADY %0d; %0d batch updates and %0d rejected batches after it, %0d updates in the run",
                    back_period,
                    back_error,
                    back_batch,
                    back_steady,
                    updates - updates_back,
                    rejected - rejected_back,
                    updates
                    ));
  if (fade) expect_that(losses >= 1, "no LOCK_LOST in the fade");
  else expect_that(losses + changes >= 1, "neither MODE_CHANGE nor LOCK_LOST at the guard change");
  expect_that(left, "tracking never left after the event");
  expect_that(back, "tracking never reached again after the event");
  expect_that(acquisition_batch, "DETECT.SCO_BATCH cleared in the acquisition after the event");
  expect_that(acquisition_worst <= keep_limit, $sformatf(
              "SCO_EST moved %.4f ppm in the acquisition after the event, limit %.4f",
              acquisition_worst,
              keep_limit
              ));
  if (back) begin
    expect_that(back_batch, "DETECT.SCO_BATCH clear when tracking starts again");
    expect_that(back_steady, "SCO loop not in its steady gear when tracking starts again");
    expect_that(updates > updates_back, "no batch update after tracking started again");
    check_pull_in(event_period, 1e9, bound);
  end

  // Every output symbol, except those sent from four periods before the event to one after it
  judge_every_symbol(plusarg_real("SYMBOL_MARGIN", margin), event_line > 4 * period ? event_line - 4 * period : 0,
                     event_end + period);
  if (!fade)
    expect_that(scoreboard.wrong_mode == 0, $sformatf(
                "%0d symbols output under the wrong mode", scoreboard.wrong_mode));
  figures.push_back(scoreboard.mer_summary());
endtask
