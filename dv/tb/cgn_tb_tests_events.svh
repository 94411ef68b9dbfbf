// =============================================================================
// cgn_tb_tests_events.svh
// Completion events against their W1C clear
// =============================================================================

// CQ_TAIL is shown two cycles after the B handshake of a completion write, and its event counts
// one cycle later. irq_o follows a flag one cycle after a read shows it.
localparam longint unsigned EvtTailLag  = 2;
localparam longint unsigned EvtEventLag = 3;
localparam longint unsigned EvtIrqLag   = 1;

typedef struct {
  int offset;
  bit error;
  bit preset;
  bit read_tail;
} evt_trial_t;

bit              evt_irq       [$];
longint unsigned evt_irq_first;
longint unsigned evt_lite_lag;
int unsigned     evt_missed;

// -----------------------------------------------------------------------------
// Expected values
// -----------------------------------------------------------------------------
// A flag as a read with its AR handshake in cycle t shows it. A clear in cycle C removes a flag
// set before the trial and an event of cycle C - 1 or earlier, and leaves an event of C or later.
function bit evt_shown(bit preset, bit raised, longint unsigned event_cycle, longint unsigned clear_cycle,
                       longint unsigned t);
  bit kept_preset = preset && t < clear_cycle;
  bit kept_event  = raised && event_cycle <= t && !(event_cycle < clear_cycle && clear_cycle <= t);
  return kept_preset || kept_event;
endfunction

function string evt_name(int offset);
  if (offset == 0) return "C";
  if (offset < 0) return $sformatf("C - %0d", -offset);
  return $sformatf("C + %0d", offset);
endfunction

// -----------------------------------------------------------------------------
// Port watch and timed clear
// -----------------------------------------------------------------------------
// irq_o is sampled at the falling edge, where it and the cycle count belong to the same cycle.
task automatic evt_watch_irq(longint unsigned first, longint unsigned last);
  evt_irq.delete();
  evt_irq_first = first;
  do begin
    @(negedge vif.clk_i);
    if (vif.cycle >= first) evt_irq.push_back(vif.irq);
  end while (vif.cycle < last);
endtask

task automatic evt_port_free();
  while (!lite.idle()) @(posedge vif.clk_i);
endtask

// Cycles from the raised valid signals of a timed write to its AW and W handshake
task automatic evt_calibrate();
  cgn_tb_lite_op   op;
  logic     [31:0] enable;
  longint unsigned issue_at;
  host.rd(RegEventEn, enable);
  evt_port_free();
  issue_at = vif.cycle + 16;
  op       = lite.post_write_at(RegEventEn, enable, issue_at);
  lite.wait_done(op);
  tb_check(op.resp == AxiRespOkay && op.aw_cycle == op.w_cycle && op.aw_cycle >= issue_at &&
           op.aw_cycle < issue_at + 8, $sformatf(
           "timed write raised in cycle %0d: AW taken in %0d, W in %0d, response %0d", issue_at,
           op.aw_cycle, op.w_cycle, op.resp));
  evt_lite_lag = (op.aw_cycle >= issue_at) ? op.aw_cycle - issue_at : 0;
  tb_info($sformatf("timed write taken %0d cycles after its valid signals rose", evt_lite_lag));
endtask

// -----------------------------------------------------------------------------
// One trial
// -----------------------------------------------------------------------------
// The completion's response is held, then released so that its B handshake N falls offset cycles
// after the cycle C in which the W1C is taken. A read goes with the W1C, of EVENTS or of CQ_TAIL.
task automatic evt_trial(evt_trial_t trial);
  cgn_tb_chunk     chunk;
  cgn_tb_lite_op   clear_op;
  cgn_tb_lite_op   read_op;
  logic     [31:0] data;
  logic     [31:0] cpl_ok;
  logic     [31:0] expected;
  logic     [31:0] mask     = trial.error ? 32'h5 : 32'h1;
  logic     [ 1:0] resp     = trial.error ? AxiRespSlverr : AxiRespOkay;
  longint unsigned limit;
  longint unsigned release_at;
  longint unsigned clear_at;
  longint unsigned b_cycle  = 0;
  longint unsigned clear_cycle;
  longint unsigned event_cycle;
  longint unsigned read_cycle;
  longint unsigned final_cycle;
  int unsigned     index;
  int unsigned     next;
  int unsigned     marks;
  int unsigned     count;
  int unsigned     b_count  = 0;
  int unsigned     wrong    = 0;
  logic     [ 1:0] b_resp   = '0;
  bit              aligned;
  bit              completion;
  bit              fatal;
  string           irq_trace = "";
  string           first_wrong = "";
  string           what;

  what = $sformatf("%s, B at %s, COMPLETION %s before, %s read with the clear",
                   trial.error ? "SLVERR" : "OKAY", evt_name(trial.offset), trial.preset ? "set" : "clear",
                   trial.read_tail ? "CQ_TAIL" : "EVENTS");

  // Flags before the trial
  host.wr(RegEvents, 32'h3F);
  if (trial.preset) begin
    submit_simple(make_desc(0, $urandom_range(48, 8), 0));
    drain();
    hold_settle();

    // The event counts three cycles after the B handshake that ends the settle.
    host.wait_cycles(8);
  end
  host.expect_reg(RegEvents, 32'(trial.preset), 32'h3F, {"EVENTS before the trial, ", what});
  index = host.cq_head;
  next  = (index + 1) % host.cq_size;
  host.expect_reg(RegCqTail, index, 32'hFFFF, {"CQ_TAIL before the trial, ", what});
  host.counter(CntCplOk, cpl_ok);
  host.wr(RegEventEn, mask);

  // Completion write with its response held
  if (trial.error) dram.add_error(host.cq_base + 64'(32 * index), 32, 0, 1, AxiRespSlverr, 1);
  dram.b_hold_until[AxiIdCpl] = '1;
  submit(make_desc(0, $urandom_range(48, 8), $urandom_range(4, 0)), chunk);
  limit = vif.cycle + 400000;
  while (dram.b_q[AxiIdCpl].size() == 0 && vif.cycle < limit) @(posedge vif.clk_i);
  if (dram.b_q[AxiIdCpl].size() == 0) begin
    tb_fail({"completion write not received while its response is held, ", what});
    dram.b_hold_until[AxiIdCpl] = 0;
    dram.clear_errors();
    return;
  end
  tb_check(dram.b_q[AxiIdCpl][0].addr == host.cq_base + 64'(32 * index), $sformatf(
           "completion write at %h with its response held, expected ring index %0d, %s",
           dram.b_q[AxiIdCpl][0].addr, index, what));
  host.wait_cycles(dram.max_latency + 8);
  host.expect_reg(RegCqTail, index, 32'hFFFF, {"CQ_TAIL with the response held, ", what});
  host.expect_reg(RegEvents, 32'(trial.preset), 32'h3F, {"EVENTS with the response held, ", what});

  // Response and clear placed on their cycles
  evt_port_free();
  marks      = dram.b_log.size();
  release_at = vif.cycle + 40;
  clear_at   = 64'(longint'(release_at) - longint'(trial.offset));
  dram.b_hold_until[AxiIdCpl] = release_at;
  read_op        = lite.make_op(1'b0, trial.read_tail ? RegCqTail : RegEvents, '0, 4'hF);
  read_op.delay  = 0;
  lite.side_next = read_op;
  clear_op       = lite.post_write_at(RegEvents, mask, clear_at - evt_lite_lag);
  final_cycle    = ((release_at + EvtEventLag > clear_at) ? release_at + EvtEventLag : clear_at) + 12;
  fork
    evt_watch_irq(((release_at < clear_at) ? release_at : clear_at) - 4, final_cycle);
    begin
      lite.wait_done(clear_op);
      lite.wait_done(read_op);
    end
  join

  // Alignment reached at the ports
  for (int unsigned i = marks; i < dram.b_log.size(); i++) begin
    if (dram.b_log[i].id == AxiIdCpl) begin
      b_count++;
      b_cycle = dram.b_log[i].cycle;
      b_resp  = dram.b_log[i].resp;
    end
  end
  tb_check(b_count == 1 && b_resp == resp, $sformatf(
           "%0d completion B handshakes after the release, response %0d, %s", b_count, b_resp, what));
  tb_check(b_cycle == release_at, $sformatf(
           "completion B handshake in cycle %0d, BVALID raised in cycle %0d, %s", b_cycle, release_at, what));
  tb_check(clear_op.resp == AxiRespOkay && clear_op.aw_cycle == clear_op.w_cycle, $sformatf(
           "W1C answered %0d, AW taken in cycle %0d and W in %0d, %s", clear_op.resp, clear_op.aw_cycle,
           clear_op.w_cycle, what));
  tb_check(clear_op.done_cycle == clear_op.aw_cycle + 1, $sformatf(
           "W1C taken in cycle %0d answered in cycle %0d, %s", clear_op.aw_cycle, clear_op.done_cycle, what));
  clear_cycle = clear_op.aw_cycle;
  event_cycle = b_cycle + EvtEventLag;
  read_cycle  = read_op.aw_cycle;
  aligned     = longint'(b_cycle) - longint'(clear_cycle) == longint'(trial.offset);
  tb_check(aligned, $sformatf("alignment not reached: B handshake in cycle %0d, W1C taken in cycle %0d, %s",
                              b_cycle, clear_cycle, what));
  if (!aligned) evt_missed++;

  // irq_o in every cycle of the window
  foreach (evt_irq[i]) begin
    longint unsigned t = evt_irq_first + 64'(i);
    bit              high;
    completion = evt_shown(trial.preset, !trial.error, event_cycle, clear_cycle, t - EvtIrqLag);
    fatal      = evt_shown(1'b0, trial.error, event_cycle, clear_cycle, t - EvtIrqLag);
    high       = completion || (trial.error && fatal);
    irq_trace  = {irq_trace, evt_irq[i] ? "1" : "0"};
    if (evt_irq[i] != high) begin
      if (wrong == 0) first_wrong = $sformatf("cycle C %s %0d: irq_o %0d, expected %0d",
                                              (t >= clear_cycle) ? "+" : "-",
                                              (t >= clear_cycle) ? t - clear_cycle : clear_cycle - t,
                                              evt_irq[i], high);
      wrong++;
    end
  end
  tb_check(evt_irq.size() > 0 && wrong == 0, $sformatf(
           "irq_o wrong in %0d cycles, first at %s, trace from C - %0d: %s, %s", wrong, first_wrong,
           clear_cycle - evt_irq_first, irq_trace, what));

  // Read taken with the W1C
  tb_check(read_op.resp == AxiRespOkay, $sformatf("read beside the W1C answered %0d, %s", read_op.resp, what));
  if (trial.read_tail) begin
    expected = (!trial.error && read_cycle >= b_cycle + EvtTailLag) ? next : index;
    tb_check(read_op.rdata[15:0] == expected[15:0], $sformatf(
             "CQ_TAIL with AR in C %s %0d reads %0d, expected %0d, %s", (read_cycle >= clear_cycle) ? "+" : "-",
             (read_cycle >= clear_cycle) ? read_cycle - clear_cycle : clear_cycle - read_cycle,
             read_op.rdata[15:0], expected, what));
  end else begin
    expected = '0;
    expected[EvCompletion] = evt_shown(trial.preset, !trial.error, event_cycle, clear_cycle, read_cycle);
    expected[EvFatal]      = evt_shown(1'b0, trial.error, event_cycle, clear_cycle, read_cycle);
    tb_check(read_op.rdata[5:0] == expected[5:0], $sformatf(
             "EVENTS with AR in C %s %0d reads %h, expected %h, %s", (read_cycle >= clear_cycle) ? "+" : "-",
             (read_cycle >= clear_cycle) ? read_cycle - clear_cycle : clear_cycle - read_cycle,
             read_op.rdata[5:0], expected[5:0], what));
  end

  // Flags, CQ_TAIL and irq_o once both have landed
  host.rd(RegEvents, data);
  expected = '0;
  expected[EvCompletion] = evt_shown(trial.preset, !trial.error, event_cycle, clear_cycle, vif.cycle);
  expected[EvFatal]      = evt_shown(1'b0, trial.error, event_cycle, clear_cycle, vif.cycle);
  tb_check(data[5:0] == expected[5:0], $sformatf("EVENTS reads %h after the trial, expected %h, %s",
                                                 data[5:0], expected[5:0], what));
  tb_check(vif.irq == ((expected & mask) != 0), $sformatf("irq_o %0d after the trial with EVENTS %h, %s",
                                                          vif.irq, data[5:0], what));
  host.expect_reg(RegCqTail, trial.error ? index : next, 32'hFFFF, {"CQ_TAIL after the trial, ", what});
  host.counter(CntCplOk, data);
  tb_check(data == cpl_ok + (trial.error ? 0 : 1), $sformatf("CPL_OK %0d after the trial, %0d before, %s",
                                                              data, cpl_ok, what));
  tb_info($sformatf("%s: N - C = %0d, read AR at C + %0d, irq_o from C - %0d: %s", what,
                    longint'(b_cycle) - longint'(clear_cycle), longint'(read_cycle) - longint'(clear_cycle),
                    clear_cycle - evt_irq_first, irq_trace));
  dram.b_hold_until[AxiIdCpl] = 0;

  if (!trial.error) begin
    hold_settle();
    poll(count);
    tb_check(count == 1, $sformatf("%0d completions read after the trial, expected 1, %s", count, what));
    return;
  end

  // Halt, then the same entry written again
  host.expect_reg(RegStatus, 32'h2, 32'h2, {"STATUS.HALTED after the failed completion write, ", what});
  host.expect_reg(RegCqErrIndex, index, 32'hFFFF, {"CQ_ERR_INDEX after the failed completion write, ", what});
  poll(count);
  tb_check(count == 0, $sformatf("%0d completions read after the failed write, %s", count, what));
  dram.clear_errors();
  host.wr(RegEvents, 32'h3F);
  host.enable(0);
  host.enable(1);
  hold_wait_entry(400000, {"for the retried completion, ", what});
  hold_settle();
  host.expect_reg(RegStatus, 0, 32'h2, {"STATUS.HALTED after the retry, ", what});
  host.expect_reg(RegCqTail, next, 32'hFFFF, {"CQ_TAIL after the retry, ", what});
  host.expect_reg(RegEvents, 32'h1, 32'h3F, {"EVENTS after the retry, ", what});
  poll(count);
  tb_check(count == 1, $sformatf("%0d completions read after the retry, expected 1, %s", count, what));
endtask

// -----------------------------------------------------------------------------
// cpl_clear
// -----------------------------------------------------------------------------
task automatic test_cpl_clear();
  evt_trial_t trials [$];
  int         offsets[$] = '{-4, -3, -2, -1, 0, 1};
  int         errors [$] = '{-4, -3, -3, -2};

  edge_watchdog(6000000, "cpl_clear");
  start(8, 8);
  bring_up(0, 0, seed);
  lite.no_delay      = 1;
  dram.valid_percent = 100;
  dram.b_log_enable  = 1;
  evt_missed         = 0;
  host.wr(RegEvents, 32'h3F);
  hold_settle();
  evt_calibrate();

  // Every offset with COMPLETION clear and set before, and each read beside the W1C
  for (int round = 0; round < 4; round++) begin
    offsets.shuffle();
    foreach (offsets[i]) trials.push_back('{offsets[i], 1'b0, round[0], round[1]});
  end

  // SLVERR with the W1C of COMPLETION and FATAL
  foreach (errors[i]) trials.push_back('{errors[i], 1'b1, i == 2, 1'b0});

  foreach (trials[i]) evt_trial(trials[i]);
  tb_check(evt_missed == 0, $sformatf("%0d of %0d trials missed their alignment", evt_missed, trials.size()));
  tb_info($sformatf("%0d trials, %0d missed their alignment", trials.size(), evt_missed));

  lite.no_delay      = 0;
  dram.valid_percent = 80;
  host.wr(RegEventEn, 0);
  final_checks();
endtask
