// =============================================================================
// cgn_tb_tests_rules.svh
// Tests for rules the trace left partly checked
// =============================================================================

// -----------------------------------------------------------------------------
// cmd_pending
// -----------------------------------------------------------------------------
localparam int unsigned PendingReads = 8;

int unsigned pending_longest;

// Issues a slot command with reads of SLOT_CMD_RESULT queued behind it, the first offered in the
// cycle of the write, then polls until bit 31 clears. The result is taken from the first clear read.
task automatic pending_cmd(int unsigned code, int unsigned slot, cgn_cmd_result_e expected, string what);
  cgn_tb_lite_op          write_op;
  cgn_tb_lite_op          reads    [$];
  logic            [31:0] data;
  longint unsigned        limit;
  longint unsigned        taken;
  int                     first_clear = -1;
  int unsigned            set_again = 0;

  lite.raw_start();
  write_op = lite.raw_write(RegSlotCmd, {16'h0, 8'(slot), 5'h0, 3'(code)});
  for (int unsigned i = 0; i < PendingReads; i++) reads.push_back(lite.raw_read(RegSlotCmdResult));
  limit = vif.cycle + 4000;
  while (!(write_op.done && reads[$].done) && vif.cycle < limit) @(posedge vif.clk_i);
  lite.raw_stop();
  if (!(write_op.done && reads[$].done)) begin
    tb_fail($sformatf("%s: the write and its reads were not all answered", what));
    return;
  end
  tb_check(write_op.resp == AxiRespOkay, $sformatf("%s: SLOT_CMD write answered %0d", what, write_op.resp));
  taken = (write_op.aw_cycle > write_op.w_cycle) ? write_op.aw_cycle : write_op.w_cycle;

  // Read beside the write
  if (reads[0].aw_cycle == write_op.aw_cycle && reads[0].aw_cycle == write_op.w_cycle) begin
    tb_check(reads[0].rdata[31], $sformatf("%s: read beside the write shows no command pending (%h)", what,
                                           reads[0].rdata));
  end else begin
    tb_fail($sformatf("%s: write at cycles %0d and %0d, first read at %0d, not in one cycle", what,
                      write_op.aw_cycle, write_op.w_cycle, reads[0].aw_cycle));
  end

  // Once clear, bit 31 stays clear and the result is final
  foreach (reads[i]) begin
    if (!reads[i].rdata[31] && first_clear < 0) first_clear = i;
    else if (reads[i].rdata[31] && first_clear >= 0) set_again++;
  end
  if (first_clear >= 0) begin
    data  = reads[first_clear].rdata;
    taken = reads[first_clear].aw_cycle - taken;
    foreach (reads[i]) begin
      if (i > first_clear && reads[i].rdata != data) set_again++;
    end
  end else begin
    limit = vif.cycle + 400000;
    do begin
      host.rd(RegSlotCmdResult, data);
    end while (data[31] && vif.cycle < limit);
    taken = vif.cycle - taken;
  end
  tb_check(!data[31], $sformatf("%s: bit 31 still set after 400,000 cycles", what));
  tb_check(set_again == 0, $sformatf("%s: %0d reads after the first clear one changed, bit 31 set again", what,
                                     set_again));
  tb_check(data[1:0] == expected && data[30:2] == 0, $sformatf("%s: SLOT_CMD_RESULT %h once clear, expected result %s",
                                                             what, data, expected.name()));
  if (32'(taken) > pending_longest) pending_longest = 32'(taken);
  tb_info($sformatf("%s: %0d reads pending, clear %0d cycles after the write", what,
                    (first_clear < 0) ? PendingReads : first_clear, taken));

  // Nothing pending afterwards
  host.rd(RegSlotCmdResult, data);
  tb_check(!data[31] && data[1:0] == expected, $sformatf("%s: SLOT_CMD_RESULT %h after the command", what, data));
endtask

task automatic pending_expect_running(int unsigned slot, string what);
  logic [31:0] data;
  host.slot_status(slot, data);
  tb_check(data[6:4] == LoadResultRunning, $sformatf("%s: slot %0d load result %0d, the LOAD or VERIFY has ended",
                                                     what, slot, data[6:4]));
  host.rd(RegStatus, data);
  tb_check(data[2], $sformatf("%s: STATUS.LOAD_BUSY clear", what));
endtask

task automatic test_cmd_pending();
  cgn_load_result_e result;
  cgn_tb_chunk      chunk;
  logic      [31:0] data;
  longint unsigned  model = model_addr(1);

  pending_longest = 0;
  start();
  bring_up(0, 0, seed);
  if (!build_net(1, 7, seed + 1)) begin
    tb_fail("cannot build network kind 7");
    return;
  end
  host.rd(RegSlotCmdResult, data);
  tb_check(!data[31], $sformatf("SLOT_CMD_RESULT %h with no command issued since the bring-up", data));

  // Idle block, a refused command
  pending_cmd(32'(SlotCmdActivate), 1, CmdResultRefused, "ACTIVATE of an EMPTY slot");

  // LOAD slowed to a DRAM latency of 1,500 cycles, commands issued while it runs
  host.wr(RegSlotModelLo, model[31:0]);
  host.wr(RegSlotModelHi, 32'(model[39:32]));
  dram.fixed_latency = 1500;
  dram.set_fixed(1);
  pending_cmd(32'(SlotCmdLoad), 1, CmdResultOk, "LOAD of slot 1");
  pending_expect_running(1, "after the LOAD was answered");
  pending_cmd(32'(SlotCmdLoad), 2, CmdResultBusy, "LOAD of slot 2 during the LOAD");
  pending_cmd(32'(SlotCmdActivate), 3, CmdResultRefused, "ACTIVATE of slot 3 during the LOAD");
  pending_cmd(32'(SlotCmdErase), 3, CmdResultOk, "ERASE of slot 3 during the LOAD");
  pending_cmd(7, 1, CmdResultRange, "code 7 during the LOAD");
  pending_expect_running(1, "after the commands issued during the LOAD");
  host.wait_load(1, result);
  tb_check(result == LoadResultOk, $sformatf("LOAD ended %s", result.name()));
  host.rd(RegSlotCmdResult, data);
  tb_check(!data[31] && data[1:0] == CmdResultRange, $sformatf("SLOT_CMD_RESULT %h after the LOAD ended", data));

  // The same during a VERIFY
  pending_cmd(32'(SlotCmdVerify), 1, CmdResultOk, "VERIFY of slot 1");
  pending_expect_running(1, "after the VERIFY was answered");
  pending_cmd(32'(SlotCmdVerify), 1, CmdResultBusy, "VERIFY of slot 1 during its VERIFY");
  pending_cmd(32'(SlotCmdActivate), 1, CmdResultRefused, "ACTIVATE of slot 1 during its VERIFY");
  pending_cmd(32'(SlotCmdRetire), 0, CmdResultOk, "RETIRE of slot 0 during the VERIFY");
  pending_cmd(32'(SlotCmdLoad), 200, CmdResultRange, "LOAD of slot 200 during the VERIFY");
  pending_expect_running(1, "after the commands issued during the VERIFY");
  host.wait_load(1, result);
  tb_check(result == LoadResultOk, $sformatf("VERIFY ended %s", result.name()));
  dram.set_fixed(0);
  host.rd(RegSlotCmdResult, data);
  tb_check(!data[31] && data[1:0] == CmdResultRange, $sformatf("SLOT_CMD_RESULT %h after the VERIFY ended", data));
  sb.slot_state[0] = SlotEmpty;

  // The verified slot runs, and a chunk for the retired one completes with SLOT
  pending_cmd(32'(SlotCmdActivate), 1, CmdResultOk, "ACTIVATE of slot 1");
  sb.slot_loaded(1, model);
  submit(make_desc(1, $urandom_range(900, 100), 0), chunk);
  submit(make_desc(0, 200, 0), chunk);
  drain();
  tb_info($sformatf("longest time from a SLOT_CMD write to its result: %0d cycles", pending_longest));
  final_checks();
endtask

// -----------------------------------------------------------------------------
// verify_rules
// -----------------------------------------------------------------------------
typedef enum int {
  RegionIn,
  RegionOut,
  RegionRes,
  RegionDw
} rules_region_e;

int unsigned rules_passed;
int unsigned rules_refused;

function void rules_fresh();
  cgn_dram_copy(model_addr(4), model_addr(7), 64'(ModelImageBytes));
endfunction

function void rules_put(int unsigned index, cgn_layer_t layer);
  bounds_write_layer(7, index, layer);
endfunction

// Writes a field of a record of image 7 bit by bit, for values the struct types do not hold
function void rules_bits(int unsigned index, int unsigned lsb, int unsigned width, longint unsigned value);
  bit              [255:0] beat;
  longint unsigned         addr = model_addr(7) + 64'(ModelLayerOffset) + 64'(32 * index);
  cgn_dram_read_beat(addr, beat);
  for (int unsigned b = 0; b < width; b++) beat[lsb+b] = value[b];
  cgn_dram_write_beat(addr, beat, '1);
endfunction

// Input length of a layer of image 4 for a chunk of MaxSamples samples
function int unsigned rules_steps_in(int unsigned index);
  int unsigned steps = cfg.MaxSamples;
  for (int unsigned l = 0; l < index; l++) begin
    int unsigned stride = 32'(program_layer(4, l).stride);
    if (stride == 0) stride = 1;
    steps = (steps + stride - 1) / stride;
  end
  return steps;
endfunction

function int unsigned rules_row(int unsigned channels);
  if (channels < cfg.ArrayDim) return channels;
  return (channels + cfg.ArrayDim - 1) / cfg.ArrayDim * cfg.ArrayDim;
endfunction

// Region bytes of a layer of image 4, as VERIFY sizes them
function int unsigned rules_bytes(int unsigned index, rules_region_e region);
  cgn_layer_t  layer = program_layer(4, index);
  int unsigned t_in = rules_steps_in(index);
  int unsigned stride = (layer.stride == 0) ? 1 : 32'(layer.stride);
  int unsigned t_out = (t_in + stride - 1) / stride;
  int unsigned groups = (32'(layer.cin) + cfg.ArrayDim - 1) / cfg.ArrayDim;
  case (region)
    RegionIn:  return t_in * rules_row(32'(layer.cin));
    RegionOut: return t_out * rules_row(32'(layer.cout));
    RegionRes: return t_out * rules_row(32'(layer.cout));
    default:   return ((t_in <= cfg.AccDepth) ? t_in : 2 * cfg.AccDepth) * groups * cfg.ArrayDim;
  endcase
endfunction

function cgn_layer_t rules_base(cgn_layer_t layer, rules_region_e region, int unsigned base);
  case (region)
    RegionIn:  layer.in_base = 20'(base);
    RegionOut: layer.out_base = 20'(base);
    RegionRes: layer.res_base = 20'(base);
    default:   layer.dw_base = 20'(base);
  endcase
  return layer;
endfunction

// Places the regions of one layer of image 7 from address 0 in the given order. The second
// starts at the first word after the first region or, for overlap, in the word holding its last byte.
function void rules_arrange(int unsigned index, rules_region_e order[$], bit overlap);
  cgn_layer_t  layer = program_layer(7, index);
  int unsigned a = cfg.ArrayDim;
  int unsigned next = 0;
  int unsigned first_end = rules_bytes(index, order[0]);
  foreach (order[i]) begin
    int unsigned base = (next + a - 1) / a * a;
    if (i == 1 && overlap) base = (first_end - 1) / a * a;
    layer = rules_base(layer, order[i], base);
    if (base + rules_bytes(index, order[i]) > next) next = base + rules_bytes(index, order[i]);
  end
  rules_put(index, layer);
endfunction

// LOAD and VERIFY of image 7 on slot 1. reason is the rule the image is built to break, empty
// for an image that must pass. A refused image must read no weights and run no chunk.
task automatic rules_case(string what, string reason, bit run_chunk = 0, bit seal = 1);
  cgn_load_result_e        result;
  cgn_load_result_e        expected = (reason == "") ? LoadResultOk : LoadResultProgram;
  logic             [31:0] data;
  longint unsigned         started;
  string                   model_reason;
  cgn_tb_chunk             chunk;

  if (seal) cgn_model_seal(model_addr(7));
  model_reason = cgn_program_reason(model_addr(7), cfg.ArrayDim, cfg.SpadBytes, cfg.RawAreas);
  tb_check(model_reason == reason, $sformatf("%s: the model gives \"%s\", the image is built for \"%s\"", what,
                                             model_reason, reason));
  host.start_load(1, model_addr(7));
  host.wait_load(1, result);
  tb_check(result == LoadResultOk, $sformatf("%s: LOAD ended %s", what, result.name()));
  started = vif.cycle;
  host.expect_slot_cmd(SlotCmdVerify, 1, CmdResultOk);
  host.wait_load(1, result);
  tb_check(result == expected, $sformatf("%s: VERIFY ended %s, expected %s", what, result.name(), expected.name()));
  host.slot_status(1, data);
  tb_check(data[1:0] == SlotLoading && data[2] == (expected == LoadResultOk), $sformatf(
           "%s: slot 1 state %0d verified %0d after VERIFY", what, data[1:0], data[2]));
  if (result == LoadResultOk) rules_passed++;
  if (result == LoadResultProgram) rules_refused++;

  if (expected == LoadResultProgram) begin
    tb_check(audit_load_reads_outside(started, model_addr(7), 64'(ModelImageBytes)) == 0, $sformatf(
             "%s: VERIFY ended %s and read outside the model image", what, result.name()));
    host.expect_slot_cmd(SlotCmdActivate, 1, CmdResultRefused);
    submit(make_desc(1, $urandom_range(400, 50), 0), chunk);
    drain();
    tb_check(audit_sample_reads(chunk.desc) == 0, $sformatf("%s: a chunk for the refused slot read samples", what));
    host.expect_slot_cmd(SlotCmdErase, 1, CmdResultOk);
  end else if (run_chunk) begin
    host.expect_slot_cmd(SlotCmdActivate, 1, CmdResultOk);
    sb.slot_loaded(1, model_addr(7));
    submit(make_desc(1, $urandom_range(700, 200), 0), chunk);
    drain();
    host.expect_slot_cmd(SlotCmdErase, 1, CmdResultOk);
    audit_wait_slot(1, SlotEmpty, {"after ", what});
    sb.slot_state[1] = SlotEmpty;
  end else begin
    host.expect_slot_cmd(SlotCmdErase, 1, CmdResultOk);
  end
endtask

task automatic rules_field(int unsigned index, int unsigned lsb, int unsigned width, longint unsigned value,
                           string what, string reason);
  rules_fresh();
  rules_bits(index, lsb, width, value);
  rules_case($sformatf("layer %0d %s", index, what), reason);
endtask

// Two regions of one layer that touch must pass, and the same two sharing bytes must not
task automatic rules_overlap(int unsigned index, rules_region_e order[$], string reason);
  string names = order[0].name();
  for (int i = 1; i < order.size(); i++) names = {names, ", ", order[i].name()};
  rules_fresh();
  rules_arrange(index, order, 0);
  rules_case($sformatf("layer %0d, %s placed in turn", index, names), "");
  rules_fresh();
  rules_arrange(index, order, 1);
  rules_case($sformatf("layer %0d, %s placed with the second on the first's last byte", index, names), reason);
endtask

task automatic test_verify_rules();
  cgn_model_hdr_t  base;
  cgn_model_hdr_t  header;
  cgn_layer_t      layer;
  cgn_layer_t      next_layer;
  int unsigned     a = cfg.ArrayDim;
  int unsigned     staging = cfg.SpadBytes - 6144 - cfg.RawAreas * 10240;
  int unsigned     last;
  int unsigned     bytes;
  int              conv = -1;
  int              dw_first = -1;
  int              dw_wide = -1;
  int              dw_res = -1;
  int              at_dim = -1;

  edge_watchdog(15000000, "verify_rules");
  rules_passed  = 0;
  rules_refused = 0;
  start();
  dram.log_enable = 1;
  if (!audit_image(4, 7, seed)) begin
    tb_fail("narrow DWPW network does not fit this configuration");
    return;
  end
  weight_area_moved[1] = weight_addr(4);
  base                 = bounds_header(4);
  last                 = 32'(base.layers) - 1;

  // Layers by role
  for (int unsigned l = 1; l < last; l++) begin
    layer = program_layer(4, l);
    if (layer.op == OpConv && 32'(layer.cout) < a && conv < 0) conv = l;
    if (layer.op == OpDwpw && dw_first < 0) dw_first = l;
    if (layer.op == OpDwpw && !layer.residual && 32'(layer.cin) >= a && 32'(layer.cout) >= a && dw_wide < 0) dw_wide = l;
    if (layer.op == OpDwpw && layer.residual && dw_res < 0) dw_res = l;
    if (!layer.residual && 32'(layer.cout) == a && at_dim < 0) at_dim = l;
  end
  tb_info($sformatf("staging area at %0d, layers: CONV %0d, DWPW %0d, %0d and %0d with residual, %0d of ArrayDim outputs",
                    staging, conv, dw_first, dw_wide, dw_res, at_dim));
  if (conv < 0 || dw_first < 0 || dw_wide < 0 || dw_res < 0 || at_dim < 0 || dw_first + 1 >= int'(last)) begin
    tb_fail("the narrow DWPW network lacks a layer this test edits");
    return;
  end

  // Image as built, with a residual region on its own input region
  rules_fresh();
  layer = program_layer(7, dw_res);
  tb_check(layer.res_base == layer.in_base, "the residual layer does not read its own input region");
  rules_case("the image as built", "", 1);

  // Header
  rules_fresh();
  header       = base;
  header.magic = header.magic ^ 32'h1;
  bounds_write_header(7, header);
  rules_case("magic with bit 0 flipped", "magic");
  rules_fresh();
  header           = base;
  header.array_dim = 8'((a == 16) ? 64 : 16);
  bounds_write_header(7, header);
  rules_case("array_dim of the other configuration", "array_dim");
  rules_fresh();
  header              = base;
  header.weight_bytes = header.weight_bytes + 16;
  bounds_write_header(7, header);
  rules_case("weight_bytes 16 bytes off the beat grid", "weight_bytes");
  rules_fresh();
  header             = base;
  header.weight_addr = header.weight_addr + 16;
  bounds_write_header(7, header);
  rules_case("weight_addr 16 bytes off the beat grid", "weight_addr alignment");
  rules_fresh();
  header             = base;
  header.weight_addr = header.weight_addr | (64'd1 << 40);
  bounds_write_header(7, header);
  rules_case("weight_addr bit 40 set", "weight_addr bits 63:40");
  rules_fresh();
  header             = base;
  header.weight_addr = header.weight_addr | (64'd1 << 63);
  bounds_write_header(7, header);
  rules_case("weight_addr bit 63 set", "weight_addr bits 63:40");

  // Record fields out of range and reserved bits
  rules_field(dw_first, 202, 1, 1, "bit 202 set", "reserved bits");
  rules_field(0, 255, 1, 1, "bit 255 set", "reserved bits");
  rules_field(conv, 0, 2, 2, "op 2", "op or act");
  rules_field(dw_res, 0, 2, 3, "op 3", "op or act");
  rules_field(conv, 2, 2, 3, "act 3", "op or act");
  rules_field(conv, 5, 4, 0, "kernel 0", "kernel");
  rules_field(conv, 9, 3, 0, "stride 0", "stride");
  rules_field(conv, 9, 3, 7, "stride 7", "stride");
  rules_field(conv, 12, 4, 0, "dilation 0", "dilation");
  rules_field(conv, 12, 4, 9, "dilation 9", "dilation");
  layer = program_layer(4, conv);
  rules_field(conv, 16, 8, (64'(layer.kernel) - 1) * 64'(layer.dilation) + 1, "pad one above (kernel - 1) x dilation", "pad");
  rules_field(dw_wide, 24, 9, 0, "cin 0", "channels");
  rules_field(conv, 33, 9, 257, "cout 257", "channels");
  rules_field(conv, 33, 9, 0, "cout 0", "channels");

  // Channel chain
  rules_field(0, 24, 9, 2, "cin 2", "layer 0 cin");
  layer = program_layer(4, dw_wide);
  rules_field(dw_wide, 24, 9, 64'(layer.cin) - 1, "cin one below the previous cout", "cin chain");
  rules_field(last, 33, 9, 6, "cout 6 on the final layer", "final cout");

  // DWPW shape and depthwise fields
  layer = program_layer(4, dw_first);
  rules_field(dw_first, 42, 4, 0, "dw_kernel 0", "dw_kernel");
  rules_field(dw_first, 46, 4, 0, "dw_dilation 0", "dw_dilation");
  rules_field(dw_first, 46, 4, 9, "dw_dilation 9", "dw_dilation");
  rules_field(dw_first, 50, 8, (64'(layer.dw_kernel) - 1) * 64'(layer.dw_dilation) + 1,
              "dw_pad one above (dw_kernel - 1) x dw_dilation", "dw_pad");
  rules_field(dw_first, 5, 4, 3, "pointwise kernel 3", "DWPW pointwise shape");
  rules_field(dw_first, 12, 4, 2, "pointwise dilation 2", "DWPW pointwise shape");

  // Residual width
  rules_field(conv, 4, 1, 1, "residual with cout below ArrayDim", "residual below ArrayDim");
  rules_field(last, 4, 1, 1, "residual on the final layer", "residual below ArrayDim");

  // Region bases off the ArrayDim grid
  layer      = program_layer(4, dw_first);
  next_layer = program_layer(4, dw_res);
  rules_field(dw_first, 58, 20, 64'(layer.in_base) + 64'(a / 2), "in_base off the grid", "input region");
  rules_field(dw_first, 118, 20, 64'(layer.dw_base) + 64'(a / 2), "dw_base off the grid", "depthwise region");
  rules_field(dw_res, 98, 20, 64'(next_layer.res_base) + 64'(a / 2), "res_base off the grid", "residual region");
  layer = program_layer(4, conv);
  rules_field(conv, 78, 20, 64'(layer.out_base) + 64'(a / 2), "out_base off the grid", "output region");

  // Regions ending at the staging area, then one word further
  bytes = rules_bytes(dw_first, RegionOut);
  tb_check(bytes % a == 0 && rules_bytes(dw_first + 1, RegionIn) == bytes, $sformatf(
           "output of layer %0d (%0d bytes) is not whole words read whole by the next layer", dw_first, bytes));
  rules_fresh();
  layer               = program_layer(7, dw_first);
  next_layer          = program_layer(7, dw_first + 1);
  layer.out_base      = 20'(staging - bytes);
  next_layer.in_base  = 20'(staging - bytes);
  rules_put(dw_first, layer);
  rules_put(dw_first + 1, next_layer);
  rules_case($sformatf("output of layer %0d and input of layer %0d ending at the staging area", dw_first,
                       dw_first + 1), "", 1);
  layer.out_base = 20'(staging - bytes + a);
  rules_put(dw_first, layer);
  rules_case($sformatf("output of layer %0d one word past the staging area", dw_first), "output region");
  rules_fresh();
  next_layer.in_base = 20'(staging - bytes + a);
  rules_put(dw_first + 1, next_layer);
  rules_case($sformatf("input of layer %0d one word past the staging area", dw_first + 1), "input region");

  bytes = rules_bytes(dw_wide, RegionDw);
  rules_fresh();
  layer         = program_layer(7, dw_wide);
  layer.dw_base = 20'(staging - bytes);
  rules_put(dw_wide, layer);
  rules_case($sformatf("depthwise region of layer %0d ending at the staging area", dw_wide), "", 1);
  layer.dw_base = 20'(staging - bytes + a);
  rules_put(dw_wide, layer);
  rules_case($sformatf("depthwise region of layer %0d one word past the staging area", dw_wide), "depthwise region");

  bytes = rules_bytes(dw_res, RegionRes);
  rules_fresh();
  layer          = program_layer(7, dw_res);
  layer.res_base = 20'((staging - bytes) / a * a);
  rules_put(dw_res, layer);
  rules_case($sformatf("residual region of layer %0d ending at the staging area", dw_res), "");
  layer.res_base = layer.res_base + 20'(a);
  rules_put(dw_res, layer);
  rules_case($sformatf("residual region of layer %0d one word past the staging area", dw_res), "residual region");

  // Regions of one layer that touch, then share a word or, for a packed map, a few bytes
  rules_overlap(dw_wide, '{RegionIn, RegionOut, RegionDw}, "output overlaps input");
  rules_overlap(dw_res, '{RegionRes, RegionOut, RegionIn, RegionDw}, "output overlaps residual");
  rules_overlap(dw_wide, '{RegionOut, RegionDw, RegionIn}, "output overlaps depthwise");
  rules_overlap(dw_wide, '{RegionIn, RegionDw, RegionOut}, "depthwise overlaps input");
  rules_overlap(dw_res, '{RegionRes, RegionDw, RegionOut, RegionIn}, "depthwise overlaps residual");
  rules_overlap(dw_first, '{RegionIn, RegionDw, RegionOut}, "depthwise overlaps input");

  // Fields that VERIFY ignores, all in one image
  rules_fresh();
  header          = base;
  header.reserved = '1;
  bounds_write_header(7, header);
  layer         = program_layer(7, 0);
  layer.in_base = '1;
  rules_put(0, layer);
  layer          = program_layer(7, last);
  layer.out_base = '1;
  rules_put(last, layer);
  layer          = program_layer(7, conv);
  layer.res_base = '1;
  layer.dw_base  = '1;
  rules_put(conv, layer);
  rules_bits(conv, 42, 4, 0);
  rules_bits(conv, 46, 4, 0);
  rules_bits(conv, 50, 8, 255);
  rules_case("header reserved bytes, layer 0 in_base, final out_base and unused residual and depthwise fields set",
             "", 1);

  // Ranges at their limits
  rules_fresh();
  layer        = program_layer(7, conv);
  layer.kernel = 15;
  layer.pad    = 8'(14 * 32'(layer.dilation));
  rules_put(conv, layer);
  rules_case($sformatf("layer %0d at kernel 15 and the largest pad", conv), "", 1);
  rules_fresh();
  layer          = program_layer(7, conv);
  layer.dilation = 8;
  layer.pad      = 8'((32'(layer.kernel) - 1) * 8);
  rules_put(conv, layer);
  rules_case($sformatf("layer %0d at dilation 8 and the largest pad", conv), "", 1);
  rules_fresh();
  layer             = program_layer(7, dw_first);
  layer.dw_kernel   = 15;
  layer.dw_dilation = 8;
  layer.dw_pad      = 8'(14 * 8);
  rules_put(dw_first, layer);
  rules_case($sformatf("layer %0d at dw_kernel 15, dw_dilation 8 and the largest dw_pad", dw_first), "", 1);
  rules_fresh();
  layer          = program_layer(7, at_dim);
  layer.residual = 1;
  layer.res_base = layer.in_base;
  rules_put(at_dim, layer);
  rules_case($sformatf("residual on layer %0d of ArrayDim output channels", at_dim), "", 1);

  // A broken rule with both CRCs stale
  rules_fresh();
  rules_bits(conv, 5, 4, 0);
  rules_case($sformatf("layer %0d kernel 0, CRCs not rewritten", conv), "kernel", 0, 0);

  tb_info($sformatf("%0d images passed VERIFY and %0d ended PROGRAM", rules_passed, rules_refused));
  final_checks();
  weight_area_moved.delete();
endtask

// -----------------------------------------------------------------------------
// raw_areas
// -----------------------------------------------------------------------------
// First sample read (valid rise) and last sample beat of each chunk, from the DRAM logs
function void raw_sample_times(cgn_desc_t desc, output longint unsigned first, output longint unsigned last,
                               output int unsigned bursts);
  longint unsigned lo = longint'(desc.sample_addr);
  longint unsigned hi = lo + sample_span(32'(desc.samples));
  first  = '1;
  last   = 0;
  bursts = 0;
  foreach (dram.ax_log[i]) begin
    if (dram.ax_log[i].write || dram.ax_log[i].id != axi_id_t'(AxiIdSample)) continue;
    if (dram.ax_log[i].addr < lo || dram.ax_log[i].addr >= hi) continue;
    if (dram.ax_log[i].valid_cycle < first) first = dram.ax_log[i].valid_cycle;
    bursts++;
  end
  foreach (dram.rd_log[i]) begin
    if (dram.rd_log[i].id != axi_id_t'(AxiIdSample)) continue;
    if (dram.rd_log[i].addr < lo || dram.rd_log[i].addr >= hi) continue;
    if (dram.rd_log[i].cycle > last) last = dram.rd_log[i].cycle;
  end
endfunction

// A chunk whose samples have not all returned is not normalized, so it still owns its raw area.
// At the first sample read of each chunk, count the chunks that have started and not finished
// reading, itself included.
task automatic raw_check_owners(cgn_tb_chunk chunks[$], string what, output int unsigned peak);
  longint unsigned first[$];
  longint unsigned last[$];
  int unsigned     bursts;
  peak = 0;
  foreach (chunks[c]) begin
    longint unsigned f;
    longint unsigned l;
    raw_sample_times(chunks[c].desc, f, l, bursts);
    first.push_back(f);
    last.push_back(l);
    if (chunks[c].expect_status == StatusOk) begin
      tb_check(bursts > 0 && l > 0, $sformatf("%s: chunk %h read %0d sample bursts", what, chunks[c].desc.tag,
                                              bursts));
      tb_check(l < chunks[c].cpl_cycle, $sformatf(
               "%s: chunk %h took its last sample beat at %0d, after its completion was read at %0d", what,
               chunks[c].desc.tag, l, chunks[c].cpl_cycle));
    end else begin
      tb_check(bursts == 0, $sformatf("%s: chunk %h with status %0d read %0d sample bursts", what,
                                      chunks[c].desc.tag, chunks[c].expect_status, bursts));
    end
  end
  foreach (chunks[c]) begin
    int unsigned owners = 0;
    if (last[c] == 0) continue;
    foreach (chunks[d]) begin
      if (last[d] != 0 && first[d] <= first[c] && last[d] >= first[c]) owners++;
    end
    if (owners > peak) peak = owners;
    tb_check(owners <= cfg.RawAreas, $sformatf(
             "%s: chunk %h started its sample reads at %0d while %0d chunks had samples unread, with %0d raw areas",
             what, chunks[c].desc.tag, first[c], owners - 1, cfg.RawAreas));
  end
  tb_info($sformatf("%s: at most %0d chunks between dispatch and normalization", what, peak));
endtask

task automatic test_raw_areas();
  cgn_tb_chunk     chunks  [$];
  cgn_tb_chunk     chunk;
  logic     [31:0] head;
  logic     [31:0] status;
  int unsigned     started = 0;
  int unsigned     returned = 0;
  int unsigned     peak;
  int unsigned     limit;

  start(16, 16);
  bring_up(0, 0, seed);
  limit = max_samples(0);
  dram.ax_log.delete();
  dram.rd_log.delete();
  dram.log_enable = 1;

  // Sample data held: the chunks that own the raw areas cannot be normalized
  dram.r_hold_until[AxiIdSample] = vif.cycle + 64'd50_000_000;
  for (int i = 0; i < 6; i++) begin
    submit(make_desc(0, $urandom_range(300, 60), 0), chunk);
    chunks.push_back(chunk);
  end
  host.wait_cycles(20000);
  host.rd(RegSqHead, head);
  host.slot_status(0, status);
  foreach (chunks[c]) begin
    if (audit_sample_reads(chunks[c].desc) > 0) started++;
  end
  foreach (dram.rd_log[i]) if (dram.rd_log[i].id == axi_id_t'(AxiIdSample)) returned++;
  tb_info($sformatf("sample data held: SQ_HEAD %0d, %0d chunks reading samples, %0d references", head[15:0],
                    started, status[12:8]));
  tb_check(returned == 0, $sformatf("%0d sample bursts returned while held", returned));
  tb_check(started <= cfg.RawAreas && 32'(head[15:0]) <= cfg.RawAreas, $sformatf(
           "%0d chunks dispatched (SQ_HEAD %0d) with no sample returned and %0d raw areas", started, head[15:0],
           cfg.RawAreas));
  tb_check(started == cfg.RawAreas, $sformatf("only %0d chunks started their sample reads, so the %0d raw areas were not all taken",
                                              started, cfg.RawAreas));
  tb_check(32'(head[15:0]) == started && 32'(status[12:8]) == started, $sformatf(
           "SQ_HEAD %0d and %0d slot references for %0d chunks reading samples", head[15:0], status[12:8], started));
  tb_info($sformatf("SQ_HEAD passed %0d chunks whose samples were still unread", started));
  dram.r_hold_until[AxiIdSample] = 0;
  drain();

  // Lengths up to the slot's limit at a fixed latency, posted behind one doorbell each
  dram.fixed_latency = 700;
  dram.set_fixed(1);
  for (int i = 0; i < 10; i++) begin
    submit(make_desc(0, (i % 3 == 0) ? limit : $urandom_range(limit, 1), i % 5), chunk);
    chunks.push_back(chunk);
  end
  submit(make_desc(0, limit + 1, 0), chunk);
  chunks.push_back(chunk);
  for (int i = 0; i < 3; i++) begin
    submit(make_desc(0, $urandom_range(limit, 1), 0), chunk);
    chunks.push_back(chunk);
  end
  drain();
  dram.set_fixed(0);

  // Random latency and ready
  for (int i = 0; i < 10; i++) begin
    submit(make_desc(0, $urandom_range(limit, 1), i % 5), chunk);
    chunks.push_back(chunk);
  end
  drain();
  raw_check_owners(chunks, "every phase", peak);
  tb_check(peak == cfg.RawAreas, $sformatf("no point with all %0d raw areas owned (peak %0d)", cfg.RawAreas, peak));
  dram.log_enable = 0;
  final_checks();
endtask

// -----------------------------------------------------------------------------
// dw_wait
// -----------------------------------------------------------------------------
// Vectors that enter the array for one chunk, one per output step of every pass
function longint unsigned dww_vectors(int unsigned slot, int unsigned samples, output bit has_dwpw);
  bit              [255:0] beat;
  cgn_model_hdr_t          header;
  longint unsigned         steps = 64'(samples);
  longint unsigned         total = 0;
  cgn_dram_read_beat(model_addr(slot), beat);
  header   = beat;
  has_dwpw = 0;
  for (int unsigned l = 0; l < 32'(header.layers); l++) begin
    cgn_layer_t  layer = program_layer(slot, l);
    int unsigned out_groups = (32'(layer.cout) + cfg.ArrayDim - 1) / cfg.ArrayDim;
    steps = (steps + 64'(layer.stride) - 1) / 64'(layer.stride);
    total += steps * 64'(out_groups * row_groups(layer));
    if (layer.op == OpDwpw) has_dwpw = 1;
  end
  return total;
endfunction

task automatic dww_phase(int unsigned slot, int unsigned chunks, output longint unsigned dw_wait);
  cgn_desc_t              descs[$];
  logic            [31:0] value;
  logic            [31:0] later;
  logic            [31:0] cycles;
  longint unsigned        vectors = 0;
  longint unsigned        cleared;
  longint unsigned        first = '1;
  longint unsigned        last = 0;
  bit                     has_dwpw = 0;
  string                  what = $sformatf("slot %0d, %0d chunk%s", slot, chunks, (chunks == 1) ? "" : "s");

  for (int unsigned i = 0; i < chunks; i++) begin
    bit d;
    descs.push_back(make_desc(slot, (i == 0) ? max_samples(slot) : $urandom_range(max_samples(slot), 1), i % 5));
    vectors += dww_vectors(slot, 32'(descs[i].samples), d);
    has_dwpw |= d;
  end
  wait_idle();
  dram.ax_log.delete();
  dram.log_enable = 1;
  host.wr(RegCounterClear, (32'(1) << CntDwWait) | (32'(1) << CntCycles));
  cleared = vif.cycle;
  stream(descs);
  wait_idle();
  dram.log_enable = 0;
  host.counter(CntDwWait, value);
  host.counter(CntCycles, cycles);

  // Chunks are in the block from their first sample read to their last completion write
  foreach (dram.ax_log[i]) begin
    if (!dram.ax_log[i].write && dram.ax_log[i].id == axi_id_t'(AxiIdSample) && dram.ax_log[i].valid_cycle < first) begin
      first = dram.ax_log[i].valid_cycle;
    end
    if (dram.ax_log[i].write && dram.ax_log[i].id == axi_id_t'(AxiIdCpl) && dram.ax_log[i].cycle > last) begin
      last = dram.ax_log[i].cycle;
    end
  end
  tb_check(last > first, $sformatf("%s: no sample read or no completion write logged", what));
  tb_info($sformatf("%s: DW_WAIT %0d, %0d cycles from the first sample read to the last completion write, %0d vectors, CYCLES %0d",
                    what, value, last - first, vectors, cycles));
  if (64'(value) + vectors > last - first) begin
    tb_info($sformatf("%s: DW_WAIT and the vectors add up to %0d, more than the %0d cycles of the chunks", what,
                      64'(value) + vectors, last - first));
  end

  if (!has_dwpw) begin
    tb_check(value == 0, $sformatf("%s: DW_WAIT %0d on a program without DWPW layers", what, value));
  end else begin
    tb_check(64'(value) <= last - first, $sformatf(
             "%s: DW_WAIT %0d, more than the %0d cycles from the first sample read to the last completion write", what,
             value, last - first));
    if (chunks == 1) begin
      tb_check(value > 0, $sformatf("%s: DW_WAIT 0 for a chunk alone on a program with DWPW layers", what));
    end
  end

  host.wait_cycles(3000);
  host.counter(CntDwWait, later);
  tb_check(later == value, $sformatf("%s: DW_WAIT moved from %0d to %0d while idle", what, value, later));
  dw_wait = 64'(value);
endtask

task automatic test_dw_wait();
  longint unsigned dw_wait;
  int              plain[2] = '{0, 9};
  int              dwpw[3] = '{7, 10, 11};

  start();
  foreach (plain[k]) bring_up(k, plain[k], seed + k);
  foreach (dwpw[k]) begin
    if (!build_net(2, dwpw[k], seed + 2 + k)) begin
      tb_fail($sformatf("cannot build network kind %0d", dwpw[k]));
      continue;
    end
    if (k > 0) begin
      host.expect_slot_cmd(SlotCmdRetire, 2, CmdResultOk);
      audit_wait_slot(2, SlotEmpty, "after RETIRE");
    end
    host.bring_up(2, model_addr(2));
    sb.slot_loaded(2, model_addr(2));
    spec_show_layers(2);
    dww_phase(2, 1, dw_wait);
    dww_phase(2, 3, dw_wait);
  end
  foreach (plain[k]) begin
    dww_phase(k, 1, dw_wait);
    dww_phase(k, 3, dw_wait);
  end
  final_checks();
endtask

// -----------------------------------------------------------------------------
// read_order
// -----------------------------------------------------------------------------
// A client counts as waiting at a decision only if its need is older than this, so that a
// request made in reply to the last address taken is never counted.
localparam longint unsigned OrderWait = 500;

// The model load ranks first once OrderLoadTurn addresses of other clients have followed its
// previous address, raised OrderLoadShare cycles or more before, and last until then
localparam int unsigned OrderLoadTurn = 16;
localparam longint unsigned OrderLoadShare = 256;

typedef cgn_tb_dram::ax_rec_t order_rec_t;

function int unsigned order_rank(axi_id_t id);
  case (id)
    AxiIdWeight: return 0;
    AxiIdParam:  return 1;
    AxiIdSample: return 2;
    AxiIdDesc:   return 3;
    default:     return 4;
  endcase
endfunction

function bit order_returned(order_rec_t read, longint unsigned t);
  foreach (dram.rd_log[i]) begin
    if (dram.rd_log[i].id == read.id && dram.rd_log[i].addr == read.addr && dram.rd_log[i].cycle <= t) return 1;
  end
  return 0;
endfunction

// Model load reads still to come, fewer than four outstanding, VERIFY written long before
function bit order_load_waits(order_rec_t reads[$], longint unsigned t, longint unsigned verify_start);
  int unsigned outstanding = 0;
  bit          later = 0;
  if (verify_start + OrderWait > t) return 0;
  foreach (reads[i]) begin
    if (reads[i].id != axi_id_t'(AxiIdLoad)) continue;
    if (reads[i].cycle > t) later = 1;
    else if (!order_returned(reads[i], t)) outstanding++;
  end
  return later && outstanding < 4;
endfunction

// A descriptor posted long before and not yet read
function bit order_desc_waits(order_rec_t reads[$], cgn_tb_chunk chunks[$], longint unsigned t);
  foreach (chunks[c]) begin
    int unsigned     index = chunks[c].seq % host.sq_size;
    longint unsigned entry = host.sq_base + 64'(32 * index);
    longint unsigned taken = '1;
    if (chunks[c].post_cycle + OrderWait > t) continue;
    foreach (reads[i]) begin
      if (reads[i].id == axi_id_t'(AxiIdDesc) && reads[i].cycle >= chunks[c].post_cycle && entry >= reads[i].addr &&
          entry < reads[i].addr + 64'(32 * reads[i].len + 32) && reads[i].cycle < taken) begin
        taken = reads[i].cycle;
      end
    end
    if (taken > t) return 1;
  end
  return 0;
endfunction

// A chunk with sample reads taken long before and still to come, every earlier one returned
function bit order_sample_waits(order_rec_t reads[$], cgn_tb_chunk chunks[$], longint unsigned t);
  foreach (chunks[c]) begin
    longint unsigned lo = longint'(chunks[c].desc.sample_addr);
    longint unsigned hi = lo + sample_span(32'(chunks[c].desc.samples));
    bit              earlier = 0;
    bit              later = 0;
    bit              unread = 0;
    foreach (reads[i]) begin
      if (reads[i].id != axi_id_t'(AxiIdSample) || reads[i].addr < lo || reads[i].addr >= hi) continue;
      if (reads[i].cycle > t) later = 1;
      else begin
        earlier = 1;
        if (reads[i].cycle + OrderWait > t || !order_returned(reads[i], t)) unread = 1;
      end
    end
    if (earlier && later && !unread) return 1;
  end
  return 0;
endfunction

task automatic test_read_order();
  cgn_load_result_e result;
  cgn_tb_chunk      chunks[$];
  cgn_tb_chunk      chunk;
  order_rec_t       reads[$];
  longint unsigned  verify_start;
  longint unsigned  since;
  int unsigned      releases = 0;
  int unsigned      contended[3] = '{0, 0, 0};
  int unsigned      picks[3][5];
  string            pairs[3] = '{"samples and model load", "descriptors and model load", "samples and descriptors"};
  int unsigned      idle_releases = 0;
  axi_id_t          waiting_ids[3] = '{axi_id_t'(AxiIdSample), axi_id_t'(AxiIdDesc), axi_id_t'(AxiIdLoad)};

  start(16, 16);
  bring_up(0, 0, seed);
  if (!build_net(1, 7, seed + 1)) begin
    tb_fail("cannot build network kind 7");
    return;
  end
  host.start_load(1, model_addr(1));
  host.wait_load(1, result);
  tb_check(result == LoadResultOk, $sformatf("LOAD ended %s", result.name()));
  wait_idle();

  // AR taken one address at a time, long after the one before
  dram.ax_log.delete();
  dram.rd_log.delete();
  dram.log_enable    = 1;
  dram.fixed_latency = 40;
  dram.set_fixed(1);
  dram.ar_allow = 0;
  dram.ar_gate  = 1;
  since         = vif.cycle;
  host.expect_slot_cmd(SlotCmdVerify, 1, CmdResultOk);
  verify_start = vif.cycle;
  host.wait_cycles(1000);
  for (int i = 0; i < 2; i++) begin
    submit(make_desc(0, max_samples(0), i), chunk);
    chunks.push_back(chunk);
  end
  while (releases < 600) begin
    longint unsigned limit;
    host.wait_cycles(1500);
    dram.ar_allow = 1;
    limit = vif.cycle + 1000;
    while (dram.ar_allow != 0 && vif.cycle < limit) @(posedge vif.clk_i);
    if (dram.ar_allow != 0) begin
      dram.ar_allow = 0;
      idle_releases++;
      if (idle_releases > 3) break;
    end else begin
      idle_releases = 0;
    end
    releases++;
    // More descriptors while samples and the VERIFY still read
    if (releases % 25 == 0 && chunks.size() < 8) begin
      submit(make_desc(0, max_samples(0), releases % 5), chunk);
      chunks.push_back(chunk);
    end
  end
  dram.ar_gate = 0;
  dram.set_fixed(0);
  drain();
  host.wait_load(1, result);
  tb_check(result == LoadResultOk, $sformatf("VERIFY under the AR gate ended %s", result.name()));
  dram.log_enable = 0;

  // Every decision after the first: the address raised once the one before was taken
  foreach (dram.ax_log[i]) begin
    if (!dram.ax_log[i].write && dram.ax_log[i].cycle >= since) reads.push_back(dram.ax_log[i]);
  end
  tb_info($sformatf("%0d releases, %0d read addresses", releases, reads.size()));
  for (int k = 1; k < reads.size(); k++) begin
    longint unsigned t = reads[k].valid_cycle;
    bit              waits[3];
    int              last_load = -1;
    int unsigned     others = 0;
    bit              load_first;
    for (int j = k - 1; j >= 0 && last_load < 0; j--) begin
      if (reads[j].id == axi_id_t'(AxiIdLoad)) last_load = j;
      else others++;
    end
    load_first = last_load >= 0 && others >= OrderLoadTurn && t >= reads[last_load].valid_cycle + OrderLoadShare;
    waits[0] = order_sample_waits(reads, chunks, t);
    waits[1] = order_desc_waits(reads, chunks, t);
    waits[2] = order_load_waits(reads, t, verify_start);
    foreach (waiting_ids[d]) begin
      // The client of the address just taken may not have asked again yet
      if (waiting_ids[d] == reads[k-1].id && t < reads[k-1].cycle + OrderWait) waits[d] = 0;
    end
    if (waits[0] && waits[2]) begin
      contended[0]++;
      picks[0][order_rank(reads[k].id)]++;
    end
    if (waits[1] && waits[2]) begin
      contended[1]++;
      picks[1][order_rank(reads[k].id)]++;
    end
    if (waits[0] && waits[1]) begin
      contended[2]++;
      picks[2][order_rank(reads[k].id)]++;
    end
    foreach (waiting_ids[d]) begin
      int unsigned waiting_rank = order_rank(waiting_ids[d]);
      int unsigned taken_rank = order_rank(reads[k].id);
      // Before the first logged load address the model load's rank is not known
      if (last_load < 0 && (waiting_ids[d] == axi_id_t'(AxiIdLoad) || reads[k].id == axi_id_t'(AxiIdLoad))) continue;
      if (load_first && waiting_ids[d] == axi_id_t'(AxiIdLoad)) waiting_rank = 0;
      if (load_first && reads[k].id == axi_id_t'(AxiIdLoad)) taken_rank = 0;
      if (waits[d] && waiting_ids[d] != reads[k].id && waiting_rank <= taken_rank) begin
        tb_fail($sformatf("read on ID %0d at %h raised at %0d while ID %0d had waited %0d cycles or more%s",
                          reads[k].id, reads[k].addr, t, waiting_ids[d], OrderWait,
                          load_first ? ", the model load on its turn" : ""));
      end else begin
        tb_pass();
      end
    end
  end
  foreach (pairs[p]) begin
    tb_info($sformatf("%s waiting at %0d choices, taken: weights %0d, parameters %0d, samples %0d, descriptors %0d, model load %0d",
                      pairs[p], contended[p], picks[p][0], picks[p][1], picks[p][2], picks[p][3], picks[p][4]));
  end
  tb_check(contended[1] > 0, "no decision with a descriptor read and a model load read both waiting");
  tb_check(contended[0] > 0, "no decision with a sample read and a model load read both waiting");
  tb_check(contended[2] > 0, "no decision with a sample read and a descriptor read both waiting");
  final_checks();
endtask
