// =============================================================================
// cgn_tb_slot_event_mon.sv
// Event cycles of SLOT_DONE, SLOT_REFUSED and SLOT_EMPTY
// =============================================================================

// Monitors look at a few fields of the wide channel structs.
// verilator lint_off UNUSEDSIGNAL
module cgn_tb_slot_event_mon
  import cgn_pkg::*;
  import cgn_axi_pkg::*;
  import cgn_tb_pkg::*;
#(
    parameter cgn_cfg_t Cfg = CgnDefaultCfg
) (
    input logic            clk_i,
    input logic            rst_ni,
    input longint unsigned cycle_i,
    input cgn_axi_req_t    axi_req_i,
    input cgn_axi_rsp_t    axi_rsp_i,
    input cgn_lite_req_t   reg_req_i,
    input cgn_lite_rsp_t   reg_rsp_i,
    input logic            irq_i
);

  localparam longint unsigned Never      = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam longint unsigned ImageBytes = 64'd1312;
  localparam longint unsigned AddrTop    = 64'h100_0000_0000;
  localparam int unsigned     ImageBeats = 41;
  localparam int unsigned     ReportLimit = 12;

  // Flags watched here, as bit numbers of EVENTS
  localparam int unsigned FlagFirst = EvSlotDone;
  localparam int unsigned FlagLast  = EvSlotEmpty;

  typedef enum int {
    StatusNone,
    StatusLoadResult,
    StatusEmpty
  } status_kind_e;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
  } span_t;

  typedef span_t span_q_t[$];

  // ---------------------------------------------------------------------------
  // One expected event
  // ---------------------------------------------------------------------------
  class slot_event;
    int unsigned     flag;
    string           what;
    longint unsigned cause;
    string           cause_name;
    span_t           expected [$];
    span_t           observed [$];
    bit              known;
    int              slot;
    status_kind_e    status_kind;
    longint unsigned window_lo;
    longint unsigned window_hi;
    bit              open;
    string           upper_note;
    string           lower_note;
  endclass

  // ---------------------------------------------------------------------------
  // Port records of one reset segment
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [11:0]     offset;
    longint unsigned cycle;
  } addr_rec_t;

  typedef struct {
    logic [31:0]     data;
    logic [3:0]      strb;
    longint unsigned cycle;
  } wdata_rec_t;

  typedef struct {
    logic [11:0]     offset;
    logic [31:0]     data;
    logic [3:0]      strb;
    longint unsigned cycle;
  } write_rec_t;

  typedef struct {
    longint unsigned cycle;
    logic [31:0]     data;
    longint unsigned model;
  } cmd_rec_t;

  typedef struct {
    longint unsigned cycle;
    logic [31:0]     data;
  } read_rec_t;

  typedef struct {
    longint unsigned cycle;
    int unsigned     slot;
    logic [31:0]     data;
  } status_rec_t;

  typedef struct {
    longint unsigned cycle;
    int unsigned     slot;
    logic [7:0]      status;
  } cpl_rec_t;

  typedef struct {
    longint unsigned first;
    longint unsigned last;
    bit              level;
  } irq_run_t;

  typedef struct {
    longint unsigned cycle;
    logic [5:0]      value;
  } enable_rec_t;

  typedef struct {
    axi_id_t     id;
    int unsigned beats;
  } burst_rec_t;

  typedef struct {
    logic [7:0] slot;
    logic [7:0] status;
  } entry_rec_t;

  addr_rec_t       aw_q        [$];
  wdata_rec_t      w_q         [$];
  write_rec_t      taken_q     [$];
  addr_rec_t       ar_q        [$];
  burst_rec_t      axi_aw_q    [$];
  entry_rec_t      axi_w_q     [$];
  entry_rec_t      cpl_wait_q  [$];
  int unsigned     axi_w_beat;

  cmd_rec_t        cmds        [$];
  read_rec_t       event_reads [$];
  read_rec_t       result_reads[$];
  status_rec_t     status_reads[$];
  cpl_rec_t        cpls        [$];
  longint unsigned beats       [$];
  longint unsigned clears      [6][$];
  enable_rec_t     enables     [$];
  irq_run_t        irq_runs    [$];

  bit              in_reset = 1'b1;
  longint unsigned segment_start;
  longint unsigned last_cycle;
  logic     [39:0] model_addr;
  bit              irq_level;
  longint unsigned irq_first;

  // Totals over the test
  int unsigned     total_cmds;
  int unsigned     total_raised [6];
  int unsigned     total_checked[6];
  int unsigned     total_exact  [6];
  int unsigned     total_unknown;
  int unsigned     mismatches;

  // ---------------------------------------------------------------------------
  // Span sets
  // ---------------------------------------------------------------------------
  function automatic span_q_t span_one(longint unsigned lo, longint unsigned hi);
    span_q_t set;
    set.push_back('{lo, hi});
    return set;
  endfunction

  function automatic span_q_t span_and(span_q_t set, longint unsigned lo, longint unsigned hi);
    span_q_t result;
    foreach (set[i]) begin
      longint unsigned a = (set[i].lo > lo) ? set[i].lo : lo;
      longint unsigned b = (set[i].hi < hi) ? set[i].hi : hi;
      if (a <= b) result.push_back('{a, b});
    end
    return result;
  endfunction

  function automatic span_q_t span_cut(span_q_t set, longint unsigned lo, longint unsigned hi);
    span_q_t result;
    foreach (set[i]) begin
      if (set[i].hi < lo || set[i].lo > hi) begin
        result.push_back(set[i]);
      end else begin
        if (set[i].lo < lo) result.push_back('{set[i].lo, lo - 1});
        if (set[i].hi > hi) result.push_back('{hi + 1, set[i].hi});
      end
    end
    return result;
  endfunction

  function automatic span_q_t span_meet(span_q_t a, span_q_t b);
    span_q_t result;
    foreach (b[i]) begin
      span_q_t part = span_and(a, b[i].lo, b[i].hi);
      foreach (part[j]) result.push_back(part[j]);
    end
    return result;
  endfunction

  function automatic bit span_hits(span_q_t set, longint unsigned lo, longint unsigned hi);
    return span_and(set, lo, hi).size() > 0;
  endfunction

  function automatic longint unsigned span_min(span_q_t set);
    longint unsigned value = Never;
    foreach (set[i]) if (set[i].lo < value) value = set[i].lo;
    return value;
  endfunction

  function automatic longint unsigned span_max(span_q_t set);
    longint unsigned value = 0;
    foreach (set[i]) if (set[i].hi > value) value = set[i].hi;
    return value;
  endfunction

  function automatic string rel(longint unsigned cycle, longint unsigned base, string name);
    if (cycle == Never) return "never";
    if (cycle >= base) return $sformatf("%s + %0d", name, cycle - base);
    return $sformatf("%s - %0d", name, base - cycle);
  endfunction

  function automatic string span_text(span_q_t set, longint unsigned base, string name);
    string text = "";
    if (set.size() == 0) return "no cycle";
    foreach (set[i]) begin
      if (i > 0) text = {text, ", "};
      if (i == 6) return {text, "..."};
      if (set[i].lo == set[i].hi) text = {text, rel(set[i].lo, base, name)};
      else if (set[i].hi == Never) text = {text, rel(set[i].lo, base, name), " or later"};
      else text = {text, rel(set[i].lo, base, name), " to ", rel(set[i].hi, base, name)};
    end
    return text;
  endfunction

  function automatic string flag_name(int unsigned flag);
    case (flag)
      EvSlotDone:    return "SLOT_DONE";
      EvSlotRefused: return "SLOT_REFUSED";
      default:       return "SLOT_EMPTY";
    endcase
  endfunction

  function automatic string cmd_name(int unsigned code);
    case (code)
      SlotCmdLoad:     return "LOAD";
      SlotCmdVerify:   return "VERIFY";
      SlotCmdActivate: return "ACTIVATE";
      SlotCmdRetire:   return "RETIRE";
      SlotCmdErase:    return "ERASE";
      default:         return $sformatf("code %0d", code);
    endcase
  endfunction

  function automatic string result_name(int unsigned result);
    case (result)
      CmdResultOk:      return "OK";
      CmdResultRefused: return "REFUSED";
      CmdResultBusy:    return "BUSY";
      default:          return "RANGE";
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Port sampling
  // ---------------------------------------------------------------------------
  function automatic void write_done(write_rec_t write);
    if (write.offset == 12'(RegSlotCmd)) begin
      cmds.push_back('{write.cycle, write.data, 64'({model_addr[39:5], 5'b0})});
      total_cmds++;
    end else if (write.offset == 12'(RegSlotModelLo)) begin
      model_addr[31:5] = write.data[31:5];
    end else if (write.offset == 12'(RegSlotModelHi)) begin
      model_addr[39:32] = write.data[7:0];
    end else if (write.offset == 12'(RegEvents)) begin
      for (int unsigned f = FlagFirst; f <= FlagLast; f++) if (write.data[f]) clears[f].push_back(write.cycle);
    end else if (write.offset == 12'(RegEventEn)) begin
      enables.push_back('{write.cycle, write.data[5:0]});
    end
  endfunction

  function automatic void read_done(logic [11:0] offset, longint unsigned cycle, logic [31:0] data);
    if (offset == 12'(RegEvents)) begin
      event_reads.push_back('{cycle, data});
    end else if (offset == 12'(RegSlotCmdResult)) begin
      result_reads.push_back('{cycle, data});
    end else if (offset >= 12'(RegSlotStatus) && offset < 12'(RegSlotStatus + 4 * Cfg.NumSlots) &&
                 offset[1:0] == 2'b00) begin
      status_reads.push_back('{cycle, 32'(offset - 12'(RegSlotStatus)) / 4, data});
    end
  endfunction

  function automatic void sample();
    // Register writes, taken with address and data together
    if (reg_req_i.aw_valid && reg_rsp_i.aw_ready) aw_q.push_back('{reg_req_i.aw.addr[11:0], cycle_i});
    if (reg_req_i.w_valid && reg_rsp_i.w_ready) w_q.push_back('{reg_req_i.w.data, reg_req_i.w.strb, cycle_i});
    while (aw_q.size() > 0 && w_q.size() > 0) begin
      addr_rec_t  addr = aw_q.pop_front();
      wdata_rec_t data = w_q.pop_front();
      taken_q.push_back('{addr.offset, data.data, data.strb, (addr.cycle > data.cycle) ? addr.cycle : data.cycle});
    end
    if (reg_rsp_i.b_valid && reg_req_i.b_ready && taken_q.size() > 0) begin
      write_rec_t write = taken_q.pop_front();
      if (reg_rsp_i.b_resp == AxiRespOkay && write.strb == 4'hF) write_done(write);
    end

    // Register reads
    if (reg_req_i.ar_valid && reg_rsp_i.ar_ready) ar_q.push_back('{reg_req_i.ar.addr[11:0], cycle_i});
    if (reg_rsp_i.r_valid && reg_req_i.r_ready && ar_q.size() > 0) begin
      addr_rec_t addr = ar_q.pop_front();
      if (reg_rsp_i.r.resp == AxiRespOkay) read_done(addr.offset, addr.cycle, reg_rsp_i.r.data);
    end

    // Model load and verify beats
    if (axi_rsp_i.r_valid && axi_req_i.r_ready && axi_rsp_i.r.id == axi_id_t'(AxiIdLoad)) beats.push_back(cycle_i);

    // Completion entries, paired with their write bursts in AW order
    if (axi_req_i.aw_valid && axi_rsp_i.aw_ready) axi_aw_q.push_back('{axi_req_i.aw.id, 32'(axi_req_i.aw.len) + 1});
    if (axi_req_i.w_valid && axi_rsp_i.w_ready) axi_w_q.push_back('{axi_req_i.w.data[103:96], axi_req_i.w.data[39:32]});
    while (axi_aw_q.size() > 0 && axi_w_q.size() > 0) begin
      entry_rec_t entry = axi_w_q.pop_front();
      if (axi_aw_q[0].id == axi_id_t'(AxiIdCpl) && axi_w_beat == 0) cpl_wait_q.push_back(entry);
      axi_w_beat++;
      if (axi_w_beat == axi_aw_q[0].beats) begin
        void'(axi_aw_q.pop_front());
        axi_w_beat = 0;
      end
    end
    if (axi_rsp_i.b_valid && axi_req_i.b_ready && axi_rsp_i.b.id == axi_id_t'(AxiIdCpl) && cpl_wait_q.size() > 0) begin
      entry_rec_t entry = cpl_wait_q.pop_front();
      if (axi_rsp_i.b.resp == AxiRespOkay) cpls.push_back('{cycle_i, 32'(entry.slot), entry.status});
    end

    // irq_o as runs of one level
    if (irq_i != irq_level) begin
      irq_runs.push_back('{irq_first, cycle_i - 1, irq_level});
      irq_level = irq_i;
      irq_first = cycle_i;
    end
    last_cycle = cycle_i;
  endfunction

  function automatic void clear_segment();
    aw_q.delete();
    w_q.delete();
    taken_q.delete();
    ar_q.delete();
    axi_aw_q.delete();
    axi_w_q.delete();
    cpl_wait_q.delete();
    axi_w_beat = 0;
    cmds.delete();
    event_reads.delete();
    result_reads.delete();
    status_reads.delete();
    cpls.delete();
    beats.delete();
    foreach (clears[f]) clears[f].delete();
    enables.delete();
    irq_runs.delete();
    model_addr = '0;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (!in_reset) begin
        evaluate(1'b1);
        clear_segment();
      end
      in_reset = 1'b1;
    end else begin
      if (in_reset) begin
        in_reset      = 1'b0;
        segment_start = cycle_i;
        irq_level     = irq_i;
        irq_first     = cycle_i;
      end
      sample();
    end
  end

  // ---------------------------------------------------------------------------
  // Expected events
  // ---------------------------------------------------------------------------
  slot_event events[$];

  function automatic slot_event add_event(int unsigned flag, string what, longint unsigned cause, string cause_name,
                                          span_q_t expected, bit known);
    slot_event e = new();
    e.flag        = flag;
    e.what        = what;
    e.cause       = cause;
    e.cause_name  = cause_name;
    e.expected    = expected;
    e.observed    = span_one(0, Never);
    e.known       = known;
    e.slot        = -1;
    e.status_kind = StatusNone;
    e.open        = 0;
    e.upper_note  = "";
    e.lower_note  = "";
    events.push_back(e);
    return e;
  endfunction

  // Result of command i as read from SLOT_CMD_RESULT: -1 when no read showed it
  function automatic int read_result(int i);
    longint unsigned from = cmds[i].cycle;
    longint unsigned stop = (i + 1 < cmds.size()) ? cmds[i+1].cycle : Never;
    foreach (result_reads[r]) begin
      if (result_reads[r].cycle >= from && result_reads[r].cycle < stop && !result_reads[r].data[31]) begin
        return int'(result_reads[r].data[1:0]);
      end
    end
    return -1;
  endfunction

  // First command on a slot after command i that may have changed it, as its cycle
  function automatic longint unsigned next_on_slot(int i, int skip, int outcome[$], bit loads_only);
    for (int j = i + 1; j < cmds.size(); j++) begin
      if (j == skip || int'(cmds[j].data[15:8]) != int'(cmds[i].data[15:8])) continue;
      if (outcome[j] != int'(CmdResultOk) && outcome[j] != -1) continue;
      if (loads_only && cmds[j].data[2:0] != SlotCmdLoad) continue;
      return cmds[j].cycle;
    end
    return Never;
  endfunction

  function automatic void build_events(bit by_reset);
    int          outcome [$];
    int          loads   [$];
    int unsigned code;
    int unsigned slot;

    // Command results
    foreach (cmds[i]) begin
      int              result = read_result(i);
      bit              bad_code;
      bit              bad_slot;
      bit              past_top;
      int              derived = -1;
      longint unsigned c = cmds[i].cycle;
      string           what;
      code     = 32'(cmds[i].data[2:0]);
      slot     = 32'(cmds[i].data[15:8]);
      bad_code = !(code inside {SlotCmdLoad, SlotCmdVerify, SlotCmdActivate, SlotCmdRetire, SlotCmdErase});
      bad_slot = slot >= Cfg.NumSlots;
      past_top = code == SlotCmdLoad && cmds[i].model + ImageBytes > AddrTop;
      if (bad_code || bad_slot || past_top) derived = int'(CmdResultRange);
      else if (code == SlotCmdErase) derived = int'(CmdResultOk);
      if (result >= 0 && derived >= 0 && result != derived) begin
        mismatch($sformatf("%s of slot %0d written in cycle %0d answered %s, expected %s (Interface Specification, section 7.1)",
                           cmd_name(code), slot, c, result_name(result), result_name(derived)));
      end
      if (result < 0) result = derived;
      outcome.push_back(result);
      what = $sformatf("%s of slot %0d written in C = %0d", cmd_name(code), slot, c);

      // SLOT_REFUSED
      if (result < 0) begin
        span_q_t expected;
        expected.push_back('{c + 2, c + 2});
        expected.push_back('{Never, Never});
        void'(add_event(EvSlotRefused, {what, ", result not read"}, c, "C", expected, 0));
      end else if (result != int'(CmdResultOk)) begin
        span_q_t expected;
        bit      fast = (result == int'(CmdResultRange)) && (bad_code || past_top);
        bit      slow = (result != int'(CmdResultRange)) || bad_slot;
        if (fast) expected.push_back('{c + 1, c + 1});
        if (slow) expected.push_back('{c + 2, c + 2});
        void'(add_event(EvSlotRefused, $sformatf("%s, answered %s", what, result_name(result)), c, "C", expected, 1));
      end
      if (result != int'(CmdResultOk) && result != -1) continue;

      if (code inside {SlotCmdLoad, SlotCmdVerify}) loads.push_back(i);
    end

    // SLOT_EMPTY of RETIRE and ERASE
    foreach (cmds[i]) begin
      span_q_t         expected;
      slot_event       e;
      longint unsigned c = cmds[i].cycle;
      longint unsigned reload;
      code = 32'(cmds[i].data[2:0]);
      slot = 32'(cmds[i].data[15:8]);
      if (!(code inside {SlotCmdRetire, SlotCmdErase}) || slot >= Cfg.NumSlots) continue;
      if (outcome[i] != int'(CmdResultOk) && outcome[i] != -1) continue;
      reload = next_on_slot(i, -1, outcome, 1'b1);
      expected.push_back('{c + 2, c + 2});
      foreach (cpls[k]) begin
        if (cpls[k].slot != slot || !(cpls[k].status inside {8'(StatusOk), 8'(StatusBus)})) continue;
        if (cpls[k].cycle + 4 <= c + 2 || cpls[k].cycle >= reload) continue;
        expected.push_back('{cpls[k].cycle + 4, cpls[k].cycle + 4});
      end
      // A reset may come before the last reference of the slot is released.
      if (outcome[i] < 0 || (by_reset && reload == Never)) expected.push_back('{Never, Never});
      e = add_event(EvSlotEmpty, $sformatf("SLOT_EMPTY of %s of slot %0d written in C = %0d%s", cmd_name(code), slot, c,
                                           (expected.size() > 1) ? ", or N + 4 of a completion of the slot" : ""),
                    c, "C", expected, outcome[i] >= 0);
      e.open = by_reset && reload == Never;
      if (outcome[i] >= 0) begin
        e.slot        = int'(slot);
        e.status_kind = StatusEmpty;
        e.window_lo   = c + 1;
        e.window_hi   = next_on_slot(i, -1, outcome, 1'b0);
      end
    end

    // SLOT_DONE of every LOAD and VERIFY
    foreach (loads[k]) begin
      int              i = loads[k];
      longint unsigned c = cmds[i].cycle;
      longint unsigned bound = (k + 1 < loads.size()) ? cmds[loads[k+1]].cycle : Never;
      longint unsigned op_beats[$];
      longint unsigned take = 0;
      longint unsigned r = 0;
      longint unsigned lo;
      longint unsigned hi;
      span_q_t         expected;
      bit              spaced = 1;
      bit              is_load;
      bit              open = 0;
      int              erase = -1;
      string           what;
      slot_event       e;
      code    = 32'(cmds[i].data[2:0]);
      slot    = 32'(cmds[i].data[15:8]);
      is_load = code == SlotCmdLoad;
      foreach (beats[b]) if (beats[b] > c && beats[b] < bound) op_beats.push_back(beats[b]);

      // Beats taken one every other cycle, an even number of cycles after C
      foreach (op_beats[b]) begin
        longint unsigned earliest = op_beats[b] + 4;
        if (b > 0 && op_beats[b] - op_beats[b-1] < 2) spaced = 0;
        if (b > 0 && take + 2 > earliest) earliest = take + 2;
        if (((earliest - c) % 2) != 0) earliest++;
        take = earliest;
      end
      if (op_beats.size() > 0) r = op_beats[$];
      what = $sformatf("SLOT_DONE of %s of slot %0d written in C = %0d", cmd_name(code), slot, c);
      if (op_beats.size() == 0) begin
        lo = c + 13;
        hi = c + 13;
        what = {what, ", no beat read"};
      end else if (!is_load) begin
        lo = r + 16;
        hi = r + 16;
        what = {what, $sformatf(", %0d beats, last in R = C + %0d", op_beats.size(), r - c)};
      end else begin
        lo = spaced ? take + 12 : ((take + 12 > r + 16) ? take + 12 : r + 16);
        hi = spaced ? take + 12 : r + 57;
        if (lo > hi) lo = hi;
        what = {what, $sformatf(", %0d beats %s, last in R = C + %0d", op_beats.size(),
                                spaced ? "two or more cycles apart" : "some closer than two cycles", r - c)};
      end

      // ERASE of the slot before the end
      for (int j = i + 1; j < cmds.size() && cmds[j].cycle < bound; j++) begin
        if (cmds[j].data[2:0] == SlotCmdErase && 32'(cmds[j].data[15:8]) == slot) begin
          erase = j;
          break;
        end
      end
      if (erase >= 0 && cmds[erase].cycle < hi) begin
        longint unsigned limit = cmds[erase].cycle + 13;
        if (limit > hi) hi = limit;
        what = {what, $sformatf(", aborted by ERASE in C + %0d", cmds[erase].cycle - c)};
      end else begin
        erase = -1;
      end

      // The last run of a segment may have more beats to come.
      if (k + 1 == loads.size() && (by_reset || (is_load && erase < 0 && op_beats.size() < ImageBeats))) open = 1;
      expected.push_back('{lo, open ? Never : hi});
      e = add_event(EvSlotDone, what, (op_beats.size() > 0) ? r : c, (op_beats.size() > 0) ? "R" : "C",
                    expected, 1'b1);
      e.open        = open;
      e.slot        = int'(slot);
      e.status_kind = StatusLoadResult;
      e.window_lo   = c + 1;
      e.window_hi   = next_on_slot(i, erase, outcome, 1'b0);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Observations
  // ---------------------------------------------------------------------------
  // Last W1C of a flag taken in or before cycle t; a read in t shows events from then on.
  function automatic longint unsigned last_clear(int unsigned flag, longint unsigned t);
    longint unsigned from = segment_start;
    foreach (clears[flag][i]) begin
      if (clears[flag][i] > t) break;
      from = clears[flag][i];
    end
    return from;
  endfunction

  function automatic void forbid(slot_event e, longint unsigned lo, longint unsigned hi, string note);
    longint unsigned earlier = span_min(span_and(e.observed, e.cause, Never));
    e.observed = span_cut(e.observed, lo, hi);
    if (span_min(span_and(e.observed, e.cause, Never)) != earlier) e.lower_note = note;
  endfunction

  function automatic void confine(slot_event e, longint unsigned lo, longint unsigned hi, string note);
    longint unsigned earlier = span_max(e.observed);
    e.observed = span_and(e.observed, lo, hi);
    if (span_max(e.observed) != earlier) e.upper_note = note;
  endfunction

  // A read in t shows one of the flags set: some event of them must lie between its last clear and t.
  // Returns 1 when the observation narrowed an event.
  function automatic bit explain(logic [5:0] flags, longint unsigned t, string note, bit last_pass);
    slot_event       maybe[$];
    longint unsigned from [$];
    longint unsigned bound;
    foreach (events[i]) begin
      slot_event       e = events[i];
      longint unsigned start;
      if (!flags[e.flag]) continue;
      start = last_clear(e.flag, t);
      if (span_hits(span_meet(e.expected, e.observed), start, t)) begin
        maybe.push_back(e);
        from.push_back(start);
      end
    end
    if (maybe.size() == 0) begin
      if (last_pass) mismatch($sformatf("%s shows %s set with no slot event due (%s)", note, flag_list(flags), nearest(flags, t)));
      return 0;
    end
    if (maybe.size() > 1) return 0;
    bound = span_max(maybe[0].observed);
    confine(maybe[0], from[0], t, note);
    return span_max(maybe[0].observed) != bound;
  endfunction

  function automatic string flag_list(logic [5:0] flags);
    string text = "";
    for (int unsigned f = FlagFirst; f <= FlagLast; f++) begin
      if (!flags[f]) continue;
      text = (text == "") ? flag_name(f) : {text, " or ", flag_name(f)};
    end
    return text;
  endfunction

  function automatic string nearest(logic [5:0] flags, longint unsigned t);
    slot_event       best;
    longint unsigned distance = Never;
    foreach (events[i]) begin
      longint unsigned d;
      if (!flags[events[i].flag]) continue;
      d = (events[i].cause > t) ? events[i].cause - t : t - events[i].cause;
      if (d < distance) begin
        distance = d;
        best     = events[i];
      end
    end
    if (best == null) return "no slot event in this reset segment";
    return $sformatf("nearest: %s, expected %s", best.what, span_text(best.expected, best.cause, best.cause_name));
  endfunction

  function automatic logic [5:0] enable_at(longint unsigned t);
    logic [5:0] value = '0;
    foreach (enables[i]) begin
      if (enables[i].cycle > t) break;
      value = enables[i].value;
    end
    return value;
  endfunction

  // irq_o runs cut where EVENT_EN changes, leaving out the cycles in which new enables take hold
  function automatic void irq_pieces(output irq_run_t pieces[$], output logic [5:0] masks[$]);
    pieces.delete();
    masks.delete();
    foreach (irq_runs[i]) begin
      span_q_t kept = span_one(irq_runs[i].first, irq_runs[i].last);
      foreach (enables[j]) kept = span_cut(kept, enables[j].cycle, enables[j].cycle + 2);
      foreach (kept[k]) begin
        if (kept[k].lo <= segment_start) continue;
        pieces.push_back('{kept[k].lo, kept[k].hi, irq_runs[i].level});
        masks.push_back(enable_at(kept[k].lo));
      end
    end
  endfunction

  function automatic void observe();
    irq_run_t   pieces[$];
    logic [5:0] masks [$];
    bit         changed;

    irq_pieces(pieces, masks);

    // Flags seen clear, and slot status words
    foreach (event_reads[r]) begin
      for (int unsigned f = FlagFirst; f <= FlagLast; f++) begin
        longint unsigned t = event_reads[r].cycle;
        longint unsigned start;
        if (event_reads[r].data[f]) continue;
        start = last_clear(f, t);
        foreach (events[i]) begin
          if (events[i].flag == f) forbid(events[i], start, t, $sformatf("EVENTS read in %s shows it clear",
                                                                         rel(t, events[i].cause, events[i].cause_name)));
        end
      end
    end
    foreach (pieces[p]) begin
      if (pieces[p].level) continue;
      for (int unsigned f = FlagFirst; f <= FlagLast; f++) begin
        longint unsigned start;
        if (!masks[p][f]) continue;
        start = last_clear(f, pieces[p].first - 1);
        foreach (events[i]) begin
          if (events[i].flag == f) forbid(events[i], start, pieces[p].last - 1,
                                          $sformatf("irq_o low up to %s", rel(pieces[p].last, events[i].cause,
                                                                              events[i].cause_name)));
        end
      end
    end
    foreach (status_reads[r]) begin
      longint unsigned t = status_reads[r].cycle;
      logic     [31:0] data = status_reads[r].data;
      foreach (events[i]) begin
        slot_event e = events[i];
        bit        shown;
        if (e.status_kind == StatusNone || e.slot != int'(status_reads[r].slot)) continue;
        if (t < e.window_lo || t >= e.window_hi) continue;
        if (e.status_kind == StatusLoadResult) shown = data[6:4] != LoadResultRunning;
        else shown = data[1:0] == SlotEmpty && data[12:8] == 0;
        if (shown) confine(e, 0, t + 1, $sformatf("SLOT_STATUS read in %s shows it", rel(t, e.cause, e.cause_name)));
        else forbid(e, 0, t + 1, $sformatf("SLOT_STATUS read in %s does not show it yet", rel(t, e.cause, e.cause_name)));
      end
    end

    // Flags seen set, each explained by an event, until no event narrows further
    for (int pass = 0; pass < 5; pass++) begin
      bit last_pass = pass == 4;
      changed = 0;
      foreach (event_reads[r]) begin
        for (int unsigned f = FlagFirst; f <= FlagLast; f++) begin
          logic [5:0] flags = '0;
          if (!event_reads[r].data[f]) continue;
          flags[f] = 1'b1;
          if (explain(flags, event_reads[r].cycle, $sformatf("EVENTS read in cycle %0d", event_reads[r].cycle),
                      last_pass)) changed = 1;
        end
      end
      foreach (pieces[p]) begin
        logic [5:0]      flags = masks[p];
        longint unsigned points[$];
        if (!pieces[p].level || flags == 0 || flags[2:0] != 0) continue;
        points.push_back(pieces[p].first);
        for (int unsigned f = FlagFirst; f <= FlagLast; f++) begin
          if (!flags[f]) continue;
          foreach (clears[f][c]) begin
            if (clears[f][c] + 1 > pieces[p].first && clears[f][c] + 1 <= pieces[p].last) points.push_back(clears[f][c] + 1);
          end
        end
        foreach (points[q]) begin
          if (explain(flags, points[q] - 1, $sformatf("irq_o high in cycle %0d", points[q]), last_pass)) changed = 1;
        end
      end
      if (!changed && pass < 3) pass = 3;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Verdicts
  // ---------------------------------------------------------------------------
  function automatic void mismatch(string message);
    mismatches++;
    if (mismatches <= ReportLimit) tb_fail({"slot event: ", message});
    else num_failed++;
  endfunction

  function automatic void evaluate(bit by_reset);
    events.delete();
    if (irq_first <= last_cycle) irq_runs.push_back('{irq_first, last_cycle, irq_level});
    build_events(by_reset);
    observe();
    foreach (events[i]) begin
      slot_event       e = events[i];
      span_q_t         possible = span_meet(e.expected, e.observed);
      span_q_t         seen = span_and(e.observed, e.cause, Never);
      if (!e.known) begin
        total_unknown++;
        continue;
      end
      if (span_min(e.expected) > last_cycle) continue;
      if (e.open && span_max(e.observed) == Never) continue;
      total_raised[e.flag]++;
      if (possible.size() == 0) begin
        mismatch($sformatf("%s: expected %s (Interface Specification, section 4.4), observed %s (%s%s%s)", e.what,
                           span_text(e.expected, e.cause, e.cause_name), span_text(seen, e.cause, e.cause_name),
                           e.lower_note, (e.lower_note != "" && e.upper_note != "") ? ", " : "", e.upper_note));
        continue;
      end
      if (span_max(e.observed) < Never) begin
        total_checked[e.flag]++;
        tb_pass();
      end
      if (seen.size() == 1 && seen[0].lo == seen[0].hi) total_exact[e.flag]++;
    end
    irq_first = last_cycle + 1;
  endfunction

  function automatic void report();
    int unsigned raised = 0;
    int unsigned checked = 0;
    int unsigned exact = 0;
    string       parts = "";
    if (!in_reset) begin
      evaluate(1'b0);
      clear_segment();
      in_reset = 1'b1;
    end
    for (int unsigned f = FlagFirst; f <= FlagLast; f++) begin
      raised  += total_raised[f];
      checked += total_checked[f];
      exact   += total_exact[f];
      parts = {parts, $sformatf(", %s %0d/%0d/%0d", flag_name(f), total_raised[f], total_checked[f], total_exact[f])};
    end
    tb_info($sformatf("slot events: %0d commands, %0d events raised, %0d checked, %0d to the cycle%s, %0d not known, %0d mismatches",
                      total_cmds, raised, checked, exact, parts, total_unknown, mismatches));
    if (total_cmds > 0 && checked == 0) tb_fail("slot events: slot commands were issued but no slot event was checked");
  endfunction

endmodule
// verilator lint_on UNUSEDSIGNAL
