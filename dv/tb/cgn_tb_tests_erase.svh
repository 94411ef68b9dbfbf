// =============================================================================
// cgn_tb_tests_erase.svh
// Model load reads after the answer of an ERASE
// =============================================================================

typedef enum int {
  ReleaseLate,
  ReleaseEarly,
  ReleaseAtAnswer,
  ReleaseNever
} erase_release_e;

longint unsigned erase_model;
int unsigned     erase_taken_peak;

task automatic erase_result(output logic [31:0] data);
  do host.rd(RegSlotCmdResult, data); while (data[31]);
endtask

// Aborts a LOAD of slot 1, or with verify set a VERIFY, by ERASE. Unless release_at is
// ReleaseNever, the DRAM model takes the run's first burst, holds the next one at AR and opens AR
// 50 to 60 cycles after the answer, in the cycle after the ERASE write, or in the answer cycle.
task automatic erase_trial(erase_release_e release_at, bit verify);
  string                   name;
  cgn_load_result_e        result;
  cgn_cmd_result_e         answer;
  cgn_tb_lite_op           op;
  logic             [31:0] data;
  longint unsigned         started;
  longint unsigned         limit;
  longint unsigned         written;
  bit                      gate_closed;

  name = $sformatf("%s, %s", verify ? "VERIFY" : "LOAD", release_at.name());
  if (verify) begin
    host.start_load(1, erase_model);
    host.wait_load(1, result);
    tb_check(result == LoadResultOk, $sformatf("%s: LOAD ended %s", name, result.name()));
  end
  host.wr(RegEvents, 32'h3F);

  // First burst taken, the next one held at AR
  dram.set_fixed(release_at != ReleaseNever);
  dram.ar_allow         = 1;
  dram.ar_gate          = (release_at != ReleaseNever);
  dram.ar_release_armed = 0;
  dram.ar_released_at   = 0;
  started               = vif.cycle;
  if (verify) host.expect_slot_cmd(SlotCmdVerify, 1, CmdResultOk);
  else host.start_load(1, erase_model);
  limit = vif.cycle + 20000;
  if (release_at == ReleaseNever) begin
    while (audit_bursts_since(AxiIdLoad, 0, started) == 0 && vif.cycle < limit) begin
      @(posedge vif.clk_i);
    end
    host.wait_cycles($urandom_range(12, 0));
  end else begin
    while (!(dram.ar_held && dram.ar_prev.id == AxiIdLoad) && vif.cycle < limit) begin
      @(posedge vif.clk_i);
    end
    tb_check(dram.ar_held && dram.ar_prev.id == AxiIdLoad, $sformatf(
             "%s: no model load burst waits at AR after the first", name));

    // Time for the DMA to take the run's next request
    host.wait_cycles($urandom_range(60, 20));
    case (release_at)
      ReleaseLate:  dram.ar_release_offset = $urandom_range(60, 50);
      ReleaseEarly: dram.ar_release_offset = -2;
      default:      dram.ar_release_offset = 0;
    endcase
    dram.ar_release_armed = 1;
  end

  // ERASE and its answer
  op = lite.post_write_now(RegSlotCmd, {16'h0, 8'd1, 5'h0, 3'(SlotCmdErase)});
  lite.wait_done(op);
  written = (op.aw_cycle > op.w_cycle) ? op.aw_cycle : op.w_cycle;
  tb_check(op.resp == AxiRespOkay && dram.abort_open && dram.abort_slot == 1 &&
           dram.abort_write == written, $sformatf(
           "%s: ERASE written in cycle %0d opened no window of the DRAM model", name, written));
  if (!dram.abort_open) dram.ar_gate = 0;
  erase_result(data);
  tb_check(data[1:0] == CmdResultOk, $sformatf("%s: ERASE result word %h", name, data));
  host.slot_status(1, data);
  tb_check(data[1:0] == SlotEmpty, $sformatf("%s: slot state %0d after the ERASE", name,
                                             data[1:0]));
  if (release_at == ReleaseLate && dram.ar_gate) begin
    tb_check(data[6:4] == LoadResultRunning, $sformatf(
             "%s: load result %0d with a read still held at AR", name, data[6:4]));
  end else begin
    tb_check(data[6:4] inside {LoadResultRunning, LoadResultAborted}, $sformatf(
             "%s: load result %0d after the ERASE", name, data[6:4]));
  end

  // A LOAD while the aborted VERIFY drains
  if (verify && release_at == ReleaseLate) begin
    gate_closed = dram.ar_gate;
    host.slot_cmd(SlotCmdLoad, 1, answer);
    if (gate_closed) begin
      tb_check(answer == CmdResultBusy, $sformatf(
               "%s: LOAD while the aborted VERIFY drains answered %s", name, answer.name()));
    end
  end

  host.wait_load(1, result);
  tb_check(result == LoadResultAborted, $sformatf("%s: aborted run ended %s", name, result.name()));
  host.slot_status(1, data);
  tb_check(data[1:0] == SlotEmpty, $sformatf("%s: slot state %0d after the abort", name,
                                             data[1:0]));
  host.expect_reg(RegEvents, 32'h28, 32'h28, "EVENTS.SLOT_DONE and SLOT_EMPTY after the abort");

  // Reads after the answer
  tb_info($sformatf(
          "%s: ERASE written in cycle %0d, answered in %0d, AR open from %0d, %0d model load reads taken and %0d raised after the answer",
          name, dram.abort_write, dram.abort_answer, dram.ar_released_at, dram.abort_taken,
          dram.abort_raised));
  tb_check(dram.abort_taken <= cgn_tb_dram::AbortTakenMax, $sformatf(
           "%s: %0d model load reads taken after the answer", name, dram.abort_taken));
  tb_check(dram.abort_raised <= cgn_tb_dram::AbortRaisedMax, $sformatf(
           "%s: %0d model load reads raised after the answer", name, dram.abort_raised));
  case (release_at)
    ReleaseLate: begin
      tb_check(dram.ar_released_at >= dram.abort_answer + 50, $sformatf(
               "%s: AR opened in cycle %0d", name, dram.ar_released_at));
      tb_check(dram.abort_taken >= 1, $sformatf("%s: the read held at AR was not counted", name));
    end
    ReleaseAtAnswer: begin
      tb_check(dram.ar_released_at == dram.abort_answer, $sformatf(
               "%s: AR opened in cycle %0d", name, dram.ar_released_at));
      tb_check(dram.abort_taken >= 1, $sformatf("%s: the read held at AR was not counted", name));
    end
    ReleaseEarly: begin
      tb_check(dram.ar_released_at != 0 && dram.ar_released_at < dram.abort_answer, $sformatf(
               "%s: AR opened in cycle %0d", name, dram.ar_released_at));
    end
    default: ;
  endcase
  if (dram.abort_taken > erase_taken_peak) erase_taken_peak = dram.abort_taken;
  dram.ar_gate = 0;

  // The slot loads again, and an ERASE of the loaded slot leaves it EMPTY for the next trial
  host.start_load(1, erase_model);
  host.wait_load(1, result);
  tb_check(result == LoadResultOk, $sformatf("%s: LOAD after the abort ended %s", name,
                                              result.name()));
  host.expect_slot_cmd(SlotCmdErase, 1, CmdResultOk);
endtask

task automatic test_erase_window();
  cgn_tb_chunk    chunk;
  erase_release_e releases[6] = '{
      ReleaseLate, ReleaseEarly, ReleaseAtAnswer, ReleaseNever, ReleaseLate, ReleaseLate
  };

  edge_watchdog(4000000, "erase_window");
  start();
  dram.log_enable = 1;

  // The image starts three beats below a 4 KiB boundary, so a LOAD takes four bursts, one more than
  // the AR channel and the DMA can hold after the first.
  erase_model = model_addr(1) + 64'h1000 - 64'h60;
  if (cgn_net_build(seed + 1, 0, erase_model, weight_addr(1), cfg.ArrayDim, cfg.SpadBytes,
                    cfg.RawAreas, cfg.AccDepth) < 0) begin
    tb_fail("cannot build network kind 0");
    return;
  end
  dram.fixed_latency = 40;
  dram.min_latency   = 100;
  dram.max_latency   = 300;
  erase_taken_peak   = 0;

  foreach (releases[i]) erase_trial(releases[i], 0);
  erase_trial(ReleaseLate, 1);
  erase_trial(ReleaseAtAnswer, 1);
  erase_trial(ReleaseNever, 1);
  tb_info($sformatf("at most %0d model load reads taken after an answer", erase_taken_peak));

  // The slot runs a chunk after the aborts
  dram.set_fixed(0);
  dram.min_latency = 4;
  dram.max_latency = 60;
  host.bring_up(1, erase_model);
  sb.slot_loaded(1, erase_model);
  submit(make_desc(1, $urandom_range(max_samples(1), 20), 0), chunk);
  drain();
  final_checks();
endtask
