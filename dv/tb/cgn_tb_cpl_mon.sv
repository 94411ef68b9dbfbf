// =============================================================================
// cgn_tb_cpl_mon.sv
// Completion event and CQ_TAIL cycles at the ports
// =============================================================================

// Register values are seen only through the reads a test makes, so each read is checked against the value for
// the cycle of its AR handshake. The effect of a register write is known only from its response, which can come
// many cycles after the write is taken, so the model steps a cycle only once every write taken up to that cycle
// has its response.
//
// Shadow models with the event cycle one cycle early, one cycle late and with W1C at the response mark a checked
// value as cycle-exact when only the specified cycle gives it. The SLOT_* flags have no completion event, so
// irq_o is checked only while their enables are clear.

// The monitor looks at a few fields of the wide channel structs.
// verilator lint_off UNUSEDSIGNAL
module cgn_tb_cpl_mon
  import cgn_pkg::*;
  import cgn_axi_pkg::*;
  import cgn_tb_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input longint unsigned cycle_i,
    input cgn_axi_req_t    axi_req_i,
    input cgn_axi_rsp_t    axi_rsp_i,
    input cgn_lite_req_t   reg_req_i,
    input cgn_lite_rsp_t   reg_rsp_i,
    input logic            irq_i
);

  // Cycles after the B handshake N (section 5.2) and after the W1C handshake C (section 4.4)
  localparam int unsigned TailLag  = 2;
  localparam int unsigned EventLag = 3;
  localparam int unsigned ClearLag = 0;
  localparam int unsigned RespLag  = 4;

  // Model 0 follows the specification; the shadow models are one cycle off.
  localparam int unsigned NumModels   = 4;
  localparam int unsigned ReportLimit = 8;
  localparam int unsigned NumCplCnt   = 5;

  // Mismatch kinds; the first six are the read kinds of rd_kind_e
  localparam int unsigned MmPort = 0;
  localparam int unsigned MmIrq  = 6;
  localparam int unsigned MmResp = 7;
  localparam int unsigned NumMm  = 8;

  typedef struct packed {
    int unsigned                tail_lag;
    int unsigned                event_lag;
    int unsigned                clear_lag;
    logic            [15:0]     tail;
    logic            [15:0]     size;
    logic            [ 2:0]     flags;
    logic            [ 5:0]     en;
    logic [NumCplCnt-1:0][31:0] cnt;
    logic                       halted;
    logic                       enable;
    logic            [15:0]     err_index;
    bit                         tail_n_valid;
    longint unsigned            tail_n;
    int unsigned                p_write;
    int unsigned                p_tail;
    int unsigned                p_event;
  } model_t;

  // One completion write, by the cycle of its B handshake
  typedef struct packed {
    longint unsigned n;
    logic            ok;
    logic [7:0]      status;
    logic [1:0]      resp;
  } cpl_t;

  // One register write, by the cycle C in which its AW and W were taken
  typedef struct packed {
    longint unsigned c;
    logic [11:0]     off;
    logic [31:0]     data;
  } wr_t;

  typedef enum logic [2:0] {
    RdOther,
    RdTail,
    RdEvents,
    RdStatus,
    RdErrIndex,
    RdCounter
  } rd_kind_e;

  typedef struct packed {
    longint unsigned                t;
    logic            [11:0]         off;
    rd_kind_e                       kind;
    logic            [31:0]         mask;
    logic [NumModels-1:0][31:0]     exp;
    bit                             has_exp;
    bit                             has_data;
    logic            [31:0]         data;
    logic            [ 1:0]         resp;
    longint unsigned                r_cycle;
    bit                             newest_valid;
    longint unsigned                newest_n;
  } rd_t;

  typedef struct packed {
    longint unsigned t;
    logic            irq;
  } irq_t;

  model_t          m            [NumModels];
  cpl_t            cpls         [$];
  bit              cpl_checked  [$];
  wr_t             writes       [$];
  wr_t             wr_taken     [$];
  rd_t             rd_q         [$];
  irq_t            irq_q        [$];

  // Register port channels before a write is formed
  logic     [31:0] lite_aw_addr [$];
  longint unsigned lite_aw_cyc  [$];
  logic     [31:0] lite_w_data  [$];
  longint unsigned lite_w_cyc   [$];

  // AXI write channels: IDs in AW order, first-beat status of each W burst, statuses of ID 10 entries
  axi_id_t         axi_aw_id    [$];
  logic     [ 7:0] axi_w_status [$];
  logic     [ 7:0] cpl_status_q [$];
  bit              w_first;
  logic     [ 7:0] w_status;

  // Completions not yet checked, by what can check them
  int unsigned     tail_q       [$];
  int unsigned     flag_q       [3][$];
  int unsigned     cnt_q        [NumCplCnt][$];
  int unsigned     halt_q       [$];

  bit              valid;
  longint unsigned processed;
  longint unsigned reset_cycle;
  logic     [ 5:0] en_before;

  // Per-test figures
  int unsigned     n_cpl;
  int unsigned     n_ok;
  int unsigned     n_failed;
  int unsigned     n_checked;
  int unsigned     chk_tail;
  int unsigned     chk_events;
  int unsigned     chk_status;
  int unsigned     chk_err;
  int unsigned     chk_cnt;
  int unsigned     chk_resp;
  int unsigned     chk_irq;
  int unsigned     exact_reads;
  int unsigned     exact_irq;
  int unsigned     mismatches;
  int unsigned     mm_kind      [NumMm];

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------
  function automatic void mismatch(int unsigned kind, string message);
    mismatches++;
    mm_kind[kind]++;
    if (mismatches <= ReportLimit) tb_fail({"cpl_mon: ", message});
  endfunction

  function automatic void mark(int unsigned id);
    if (!cpl_checked[id]) begin
      cpl_checked[id] = 1;
      n_checked++;
    end
  endfunction

  // The last completions whose B handshake is before or just after cycle t, for a mismatch report
  function automatic string near_cpls(longint unsigned t);
    string text  = "";
    int    shown = 0;
    for (int i = int'(cpls.size()) - 1; i >= 0 && shown < 2; i--) begin
      string resp = "SLVERR";
      if (cpls[i].n > t + 64'(EventLag)) continue;
      if (cpls[i].ok) resp = "OKAY";
      else if (cpls[i].resp == AxiRespDecerr) resp = "DECERR";
      text = {text, $sformatf(" B %s of status %0d in cycle %0d (t - N = %0d);", resp, cpls[i].status, cpls[i].n,
                              longint'(t) - longint'(cpls[i].n))};
      shown++;
    end
    return (shown == 0) ? " no completion B handshake before it;" : text;
  endfunction

  function automatic string near_write(longint unsigned t, logic [11:0] off);
    for (int i = int'(writes.size()) - 1; i >= 0; i--) begin
      if (writes[i].off == off && writes[i].c <= t + 4) begin
        return $sformatf(" last write of %h to 0x%03h taken in cycle %0d (t - C = %0d)", writes[i].data, off,
                         writes[i].c, longint'(t) - longint'(writes[i].c));
      end
    end
    return "";
  endfunction

  // ---------------------------------------------------------------------------
  // Model of the specification and its shadows
  // ---------------------------------------------------------------------------
  function automatic void model_reset();
    for (int unsigned v = 0; v < NumModels; v++) begin
      m[v]           = '0;
      m[v].tail_lag  = TailLag;
      m[v].event_lag = EventLag;
      m[v].clear_lag = ClearLag;
      m[v].p_write   = writes.size();
      m[v].p_tail    = cpls.size();
      m[v].p_event   = cpls.size();
    end
    m[1].tail_lag  = TailLag - 1;
    m[1].event_lag = EventLag - 1;
    m[2].tail_lag  = TailLag + 1;
    m[2].event_lag = EventLag + 1;
    m[3].clear_lag = ClearLag + 1;
    tail_q.delete();
    halt_q.delete();
    foreach (flag_q[b]) flag_q[b].delete();
    foreach (cnt_q[i]) cnt_q[i].delete();
    en_before = '0;
  endfunction

  function automatic void apply_write(int unsigned v, wr_t w, longint unsigned eff);
    case (w.off)
      12'(RegEvents): begin
        m[v].flags &= ~w.data[2:0];
        if (v == 0) begin
          for (int unsigned b = 0; b < 3; b++) begin
            if (!w.data[b]) continue;
            while (flag_q[b].size() > 0 && cpls[flag_q[b][0]].n + 64'(EventLag) < eff) void'(flag_q[b].pop_front());
          end
        end
      end
      12'(RegEventEn): m[v].en = w.data[5:0];
      12'(RegCounterClear): begin
        for (int unsigned i = 0; i < NumCplCnt; i++) begin
          if (!w.data[i]) continue;
          m[v].cnt[i] = '0;
          if (v == 0) begin
            while (cnt_q[i].size() > 0 && cpls[cnt_q[i][0]].n + 64'(EventLag) < eff) void'(cnt_q[i].pop_front());
          end
        end
      end
      12'(RegCtrl): begin
        if (w.data[0] && !m[v].enable) m[v].halted = 1'b0;
        m[v].enable = w.data[0];
      end
      12'(RegCqSize): begin
        m[v].size         = w.data[15:0];
        m[v].tail         = '0;
        m[v].tail_n_valid = 0;
        if (v == 0) begin
          while (tail_q.size() > 0 && cpls[tail_q[0]].n < eff) void'(tail_q.pop_front());
        end
      end
      default: ;
    endcase
  endfunction

  // Effects of cycle t: writes first, so an event in the cycle of its clear is kept
  function automatic void model_step(int unsigned v, longint unsigned t);
    while (m[v].p_write < writes.size()) begin
      wr_t             w   = writes[m[v].p_write];
      longint unsigned eff = w.c + ((w.off == 12'(RegEvents)) ? 64'(m[v].clear_lag) : 64'd0);
      if (eff > t) break;
      apply_write(v, w, eff);
      m[v].p_write++;
    end
    while (m[v].p_tail < cpls.size() && cpls[m[v].p_tail].n + 64'(m[v].tail_lag) <= t) begin
      cpl_t c = cpls[m[v].p_tail];
      if (c.ok) begin
        m[v].tail         = (m[v].size != 0 && 32'(m[v].tail) + 1 >= 32'(m[v].size)) ? '0 : m[v].tail + 1;
        m[v].tail_n_valid = 1;
        m[v].tail_n       = c.n;
      end else begin
        m[v].halted    = 1'b1;
        m[v].err_index = m[v].tail;
      end
      m[v].p_tail++;
    end
    while (m[v].p_event < cpls.size() && cpls[m[v].p_event].n + 64'(m[v].event_lag) <= t) begin
      cpl_t c = cpls[m[v].p_event];
      if (c.ok) begin
        m[v].flags[EvCompletion] = 1'b1;
        if (c.status != 0) m[v].flags[EvError] = 1'b1;
        if (32'(c.status) < NumCplCnt) m[v].cnt[3'(c.status)] = m[v].cnt[3'(c.status)] + 1;
      end else begin
        m[v].flags[EvFatal] = 1'b1;
      end
      m[v].p_event++;
    end
  endfunction

  function automatic void read_value(int unsigned v, rd_kind_e kind, logic [11:0] off, output logic [31:0] value);
    case (kind)
      RdTail:     value = {16'h0, m[v].tail};
      RdEvents:   value = {29'h0, m[v].flags};
      RdStatus:   value = {30'h0, m[v].halted, 1'b0};
      RdErrIndex: value = {16'h0, m[v].err_index};
      RdCounter:  value = m[v].cnt[(off - 12'(RegCounters)) >> 2];
      default:    value = '0;
    endcase
  endfunction

  function automatic rd_kind_e kind_of(logic [11:0] off, output logic [31:0] mask);
    mask = '0;
    if (off == 12'(RegCqTail)) begin
      mask = 32'hFFFF;
      return RdTail;
    end
    if (off == 12'(RegEvents)) begin
      mask = 32'h7;
      return RdEvents;
    end
    if (off == 12'(RegStatus)) begin
      mask = 32'h2;
      return RdStatus;
    end
    if (off == 12'(RegCqErrIndex)) begin
      mask = 32'hFFFF;
      return RdErrIndex;
    end
    if (off >= 12'(RegCounters) && off < 12'(RegCounters + 4 * NumCplCnt) && off[1:0] == 2'b00) begin
      mask = '1;
      return RdCounter;
    end
    return RdOther;
  endfunction

  // Expected values of a read with AR in cycle t, and the completions it depends on
  function automatic void expect_read(int unsigned index, longint unsigned t);
    rd_t r = rd_q[index];
    for (int unsigned v = 0; v < NumModels; v++) begin
      logic [31:0] value;
      read_value(v, r.kind, r.off, value);
      r.exp[v] = value;
    end
    r.has_exp      = 1;
    r.newest_valid = (r.kind == RdTail) && m[0].tail_n_valid;
    r.newest_n     = m[0].tail_n;
    case (r.kind)
      RdTail: begin
        while (tail_q.size() > 0 && cpls[tail_q[0]].n + 64'(TailLag) <= t) mark(tail_q.pop_front());
      end
      RdEvents: begin
        for (int unsigned b = 0; b < 3; b++) begin
          if (!m[0].flags[b]) continue;
          while (flag_q[b].size() > 0 && cpls[flag_q[b][0]].n + 64'(EventLag) <= t) mark(flag_q[b].pop_front());
        end
      end
      RdStatus, RdErrIndex: begin
        if (r.kind == RdErrIndex || m[0].halted) begin
          while (halt_q.size() > 0 && cpls[halt_q[0]].n + 64'(TailLag) <= t) mark(halt_q.pop_front());
        end
      end
      RdCounter: begin
        int unsigned i = (32'(r.off) - RegCounters) >> 2;
        while (cnt_q[i].size() > 0 && cpls[cnt_q[i][0]].n + 64'(EventLag) <= t) mark(cnt_q[i].pop_front());
      end
      default: ;
    endcase
    rd_q[index] = r;
  endfunction

  function automatic string kind_name(rd_kind_e kind, logic [11:0] off);
    case (kind)
      RdTail:     return "CQ_TAIL";
      RdEvents:   return "EVENTS";
      RdStatus:   return "STATUS.HALTED";
      RdErrIndex: return "CQ_ERR_INDEX";
      RdCounter:  return $sformatf("counter %0d", (off - 12'(RegCounters)) >> 2);
      default:    return $sformatf("0x%03h", off);
    endcase
  endfunction

  function automatic string rule_of(rd_kind_e kind);
    case (kind)
      RdTail:     return "5.2: CQ_TAIL shown advanced from N + 2 for OKAY, unchanged otherwise";
      RdEvents:   return "4.4, 5.2: flag set from its event cycle N + 3, W1C taken in C clears events before C";
      RdStatus:   return "4.3, 5.2: HALTED shown from N + 2 of a failed write until ENABLE goes 0 to 1";
      RdErrIndex: return "4.3, 5.2: CQ_ERR_INDEX shown from N + 2 of a failed write";
      default:    return "4.5, 5.2: counter incremented in N + 3, clear in C keeps increments of C";
    endcase
  endfunction

  // A read with both its expected value and its data
  function automatic void check_read(rd_t r);
    bit exact = 0;
    if (r.kind == RdOther || r.resp != AxiRespOkay) return;
    for (int unsigned v = 1; v < NumModels; v++) if (((r.exp[v] ^ r.exp[0]) & r.mask) != 0) exact = 1;
    if (((r.data ^ r.exp[0]) & r.mask) != 0) begin
      mismatch(32'(r.kind), $sformatf("%s read with AR in cycle %0d returned %h, expected %h (%s);%s%s", kind_name(r.kind, r.off),
                         r.t, r.data & r.mask, r.exp[0] & r.mask, rule_of(r.kind), near_cpls(r.t),
                         near_write(r.t, (r.kind == RdCounter) ? 12'(RegCounterClear) : 12'(RegEvents))));
      return;
    end
    if (exact) exact_reads++;
    case (r.kind)
      RdTail: begin
        chk_tail++;
        if (r.newest_valid) begin
          chk_resp++;
          if (r.r_cycle < r.newest_n + 64'(RespLag)) begin
            mismatch(MmResp, $sformatf(
                     "CQ_TAIL read with AR in cycle %0d shows the entry of the B handshake in cycle %0d and returned R in cycle %0d, before N + %0d (5.2)",
                     r.t, r.newest_n, r.r_cycle, RespLag));
          end
        end
      end
      RdEvents:   chk_events++;
      RdStatus:   chk_status++;
      RdErrIndex: chk_err++;
      default:    chk_cnt++;
    endcase
  endfunction

  // irq_o in cycle t against the flags that a read in t - 1 shows; the state of every model is that of t - 1
  function automatic void irq_expect(int unsigned v, output bit known, output bit value);
    bit hi   = |(m[v].flags & m[v].en[2:0]);
    bit slot = |m[v].en[5:3];
    known = hi || !slot;
    value = hi;
  endfunction

  // One model cycle: every write taken up to t has its response.
  function automatic void step(longint unsigned t);
    bit              known   [NumModels];
    bit              value   [NumModels];
    logic     [ 2:0] enabled;
    logic     [ 5:0] en_prev = m[0].en;
    for (int unsigned v = 0; v < NumModels; v++) irq_expect(v, known[v], value[v]);
    enabled = m[0].flags & m[0].en[2:0];
    for (int unsigned v = 0; v < NumModels; v++) model_step(v, t);

    // irq_o, with EVENT_EN the same in t - 2, t - 1 and t and both cycles out of reset
    while (irq_q.size() > 0 && irq_q[0].t < t) void'(irq_q.pop_front());
    if (irq_q.size() > 0 && irq_q[0].t == t) begin
      irq_t s = irq_q.pop_front();
      if (t >= reset_cycle + 2 && en_before == en_prev && en_prev == m[0].en && known[0]) begin
        bit exact = 0;
        if (s.irq != value[0]) begin
          mismatch(MmIrq, $sformatf(
                   "irq_o %0d in cycle %0d, expected %0d: a read in cycle %0d shows flags %03b with EVENT_EN %h (4.4: irq_o in t follows a read in t - 1);%s%s",
                   s.irq, t, value[0], t - 1, enabled, en_prev, near_cpls(t - 1), near_write(t - 1, 12'(RegEvents))));
        end else begin
          for (int unsigned v = 1; v < NumModels; v++) if (known[v] && value[v] != value[0]) exact = 1;
          if (en_prev[2:0] != 0) chk_irq++;
          if (exact) exact_irq++;
          if (value[0] && en_prev[5:3] == 0 && $onehot(enabled)) begin
            for (int unsigned b = 0; b < 3; b++) begin
              if (!enabled[b]) continue;
              while (flag_q[b].size() > 0 && cpls[flag_q[b][0]].n + 64'(EventLag) <= t - 1) begin
                mark(flag_q[b].pop_front());
              end
            end
          end
        end
      end
    end
    en_before = en_prev;

    foreach (rd_q[i]) if (!rd_q[i].has_exp && rd_q[i].t == t) expect_read(i, t);
  endfunction

  // ---------------------------------------------------------------------------
  // Port watch
  // ---------------------------------------------------------------------------
  function automatic void drop_all(longint unsigned now);
    wr_taken.delete();
    rd_q.delete();
    irq_q.delete();
    lite_aw_addr.delete();
    lite_aw_cyc.delete();
    lite_w_data.delete();
    lite_w_cyc.delete();
    axi_aw_id.delete();
    axi_w_status.delete();
    cpl_status_q.delete();
    w_first     = 1;
    valid       = 1;
    processed   = now;
    reset_cycle = now;
    model_reset();
  endfunction

  function automatic void watch_axi(longint unsigned now);
    if (axi_req_i.aw_valid && axi_rsp_i.aw_ready) axi_aw_id.push_back(axi_req_i.aw.id);
    if (axi_req_i.w_valid && axi_rsp_i.w_ready) begin
      if (w_first) w_status = axi_req_i.w.data[39:32];
      w_first = axi_req_i.w.last;
      if (axi_req_i.w.last) axi_w_status.push_back(w_status);
    end
    while (axi_aw_id.size() > 0 && axi_w_status.size() > 0) begin
      axi_id_t     id     = axi_aw_id.pop_front();
      logic [ 7:0] status = axi_w_status.pop_front();
      if (id == AxiIdCpl) cpl_status_q.push_back(status);
    end
    if (axi_rsp_i.b_valid && axi_rsp_i.b.id == AxiIdCpl) begin
      cpl_t        c;
      int unsigned id = cpls.size();
      if (!axi_req_i.b_ready) begin
        mismatch(MmPort, $sformatf("BVALID with BID %0d in cycle %0d while BREADY is low (5.2: BREADY held high outside reset)",
                           AxiIdCpl, now));
        return;
      end
      c.n      = now;
      c.resp   = axi_rsp_i.b.resp;
      c.ok     = (axi_rsp_i.b.resp == AxiRespOkay);
      c.status = '0;
      if (cpl_status_q.size() > 0) c.status = cpl_status_q.pop_front();
      else mismatch(MmPort, $sformatf("completion B handshake in cycle %0d without its AW and W", now));
      cpls.push_back(c);
      cpl_checked.push_back(0);
      n_cpl++;
      tail_q.push_back(id);
      if (c.ok) begin
        n_ok++;
        flag_q[EvCompletion].push_back(id);
        if (c.status != 0) flag_q[EvError].push_back(id);
        if (32'(c.status) < NumCplCnt) cnt_q[3'(c.status)].push_back(id);
      end else begin
        n_failed++;
        flag_q[EvFatal].push_back(id);
        halt_q.push_back(id);
      end
    end
  endfunction

  function automatic void watch_lite(longint unsigned now);
    // The response of the oldest write taken; only writes that move the model are kept
    if (reg_rsp_i.b_valid && reg_req_i.b_ready && wr_taken.size() > 0) begin
      wr_t w = wr_taken.pop_front();
      if (reg_rsp_i.b_resp == AxiRespOkay &&
          w.off inside {12'(RegEvents), 12'(RegEventEn), 12'(RegCounterClear), 12'(RegCtrl), 12'(RegCqSize)}) begin
        writes.push_back(w);
      end
    end

    // A write is taken once its AW and W are both in, in one cycle C
    if (reg_req_i.aw_valid && reg_rsp_i.aw_ready) begin
      lite_aw_addr.push_back(reg_req_i.aw.addr);
      lite_aw_cyc.push_back(now);
    end
    if (reg_req_i.w_valid && reg_rsp_i.w_ready) begin
      lite_w_data.push_back(reg_req_i.w.data);
      lite_w_cyc.push_back(now);
    end
    while (lite_aw_addr.size() > 0 && lite_w_data.size() > 0) begin
      wr_t             w;
      logic     [31:0] addr   = lite_aw_addr.pop_front();
      longint unsigned aw_cyc = lite_aw_cyc.pop_front();
      longint unsigned w_cyc  = lite_w_cyc.pop_front();
      w.off  = addr[11:0];
      w.data = lite_w_data.pop_front();
      w.c    = (aw_cyc > w_cyc) ? aw_cyc : w_cyc;
      if (aw_cyc != w_cyc) begin
        mismatch(MmPort, $sformatf("register write to 0x%03h: AW taken in cycle %0d and W in cycle %0d (4.4: together in one cycle C)",
                           w.off, aw_cyc, w_cyc));
      end
      wr_taken.push_back(w);
    end

    if (reg_req_i.ar_valid && reg_rsp_i.ar_ready) begin
      rd_t r = '0;
      r.t    = now;
      r.off  = reg_req_i.ar.addr[11:0];
      r.kind = kind_of(r.off, r.mask);
      rd_q.push_back(r);
    end
    if (reg_rsp_i.r_valid && reg_req_i.r_ready) begin
      foreach (rd_q[i]) begin
        if (!rd_q[i].has_data) begin
          rd_q[i].has_data = 1;
          rd_q[i].data     = reg_rsp_i.r.data;
          rd_q[i].resp     = reg_rsp_i.r.resp;
          rd_q[i].r_cycle  = now;
          break;
        end
      end
    end
  endfunction

  initial begin
    valid = 0;
    forever begin
      @(posedge clk_i);
      if (!rst_ni) begin
        drop_all(cycle_i);
      end else if (valid) begin
        longint unsigned horizon;
        watch_axi(cycle_i);
        watch_lite(cycle_i);
        irq_q.push_back('{cycle_i, irq_i});
        horizon = (wr_taken.size() > 0) ? wr_taken[0].c - 1 : cycle_i;
        while (processed < horizon) begin
          processed++;
          step(processed);
        end
        while (rd_q.size() > 0 && rd_q[0].has_exp && rd_q[0].has_data) check_read(rd_q.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Summary, called by tb_top after the test
  // ---------------------------------------------------------------------------
  function automatic void report(string test);
    tb_info($sformatf(
            "cpl_mon %s: %0d completions (%0d OKAY, %0d failed), %0d checked; checked reads CQ_TAIL %0d (%0d with R >= N + %0d), EVENTS %0d, STATUS %0d, CQ_ERR_INDEX %0d, counters %0d; irq_o cycles %0d; cycle-exact reads %0d, irq_o cycles %0d; %0d mismatches (CQ_TAIL %0d, R before N + %0d %0d, EVENTS %0d, STATUS %0d, CQ_ERR_INDEX %0d, counters %0d, irq_o %0d, port %0d)",
            test, n_cpl, n_ok, n_failed, n_checked, chk_tail, chk_resp, RespLag, chk_events, chk_status, chk_err,
            chk_cnt, chk_irq, exact_reads, exact_irq, mismatches, mm_kind[RdTail], RespLag, mm_kind[MmResp],
            mm_kind[RdEvents], mm_kind[RdStatus], mm_kind[RdErrIndex], mm_kind[RdCounter], mm_kind[MmIrq],
            mm_kind[MmPort]));
    if (mismatches > ReportLimit) tb_fail($sformatf("cpl_mon: %0d further mismatches not shown", mismatches - ReportLimit));
    if (n_cpl > 0 && n_checked == 0) tb_fail($sformatf("cpl_mon: none of %0d completions checked", n_cpl));
  endfunction

endmodule
// verilator lint_on UNUSEDSIGNAL
