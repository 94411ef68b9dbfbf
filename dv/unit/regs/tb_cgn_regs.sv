// =============================================================================
// tb_cgn_regs.sv
// Unit testbench for the register file
// =============================================================================

module tb_cgn_regs;
  import cgn_pkg::*;
  import cgn_axi_pkg::*;

  localparam cgn_cfg_t Cfg = CgnDefaultCfg;
  localparam int unsigned NumSlots = Cfg.NumSlots;
  localparam int unsigned Cycles = 60000;
  localparam int unsigned Watchdog = 200000;

  logic                             clk;
  logic                             rst_n;

  cgn_lite_req_t                    req;
  cgn_lite_rsp_t                    rsp;
  logic                             irq;

  logic                             enable;
  dram_addr_t                       sq_base;
  logic             [         15:0] sq_size;
  logic             [         15:0] sq_tail;
  logic                             sq_reset;
  dram_addr_t                       cq_base;
  logic             [         15:0] cq_size;
  logic             [         15:0] cq_head;
  logic                             cq_reset;
  logic             [BeamWidth-1:0] beam;
  logic             [         15:0] mad_floor;
  logic             [         15:0] sq_head;
  logic             [         15:0] cq_tail;
  logic                             halted;
  logic             [         15:0] err_index;
  logic                             cmd_busy;
  logic                             dma_idle;
  logic                             cpl_valid;
  cgn_cpl_t                         cpl;
  logic                             fatal;
  logic                             slot_cmd_valid;
  cgn_slot_cmd_e                    slot_cmd_op;
  logic             [          7:0] slot_cmd_slot;
  dram_addr_t                       slot_cmd_addr;
  logic                             slot_cmd_rsp_valid;
  cgn_cmd_result_e                  slot_cmd_rsp;
  cgn_slot_info_t                   slot_info          [NumSlots];
  cgn_load_result_e                 slot_load_result   [NumSlots];
  logic             [   CtxWidth:0] slot_refs          [NumSlots];
  logic                             load_busy;
  logic                             evt_slot_done;
  logic                             evt_slot_empty;
  logic                             seq_idle;
  logic                             mxu_busy;
  logic             [          1:0] perf_class;
  logic                             dw_wait;

  cgn_regs #(
    .Cfg      (Cfg),
    .reg_req_t(cgn_lite_req_t),
    .reg_rsp_t(cgn_lite_rsp_t)
  ) u_dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .reg_req_i           (req),
    .reg_rsp_o           (rsp),
    .irq_o               (irq),
    .enable_o            (enable),
    .sq_base_o           (sq_base),
    .sq_size_o           (sq_size),
    .sq_tail_o           (sq_tail),
    .sq_reset_o          (sq_reset),
    .cq_base_o           (cq_base),
    .cq_size_o           (cq_size),
    .cq_head_o           (cq_head),
    .cq_reset_o          (cq_reset),
    .beam_o              (beam),
    .mad_floor_o         (mad_floor),
    .sq_head_i           (sq_head),
    .cq_tail_i           (cq_tail),
    .halted_i            (halted),
    .err_index_i         (err_index),
    .cmd_busy_i          (cmd_busy),
    .dma_idle_i          (dma_idle),
    .cpl_valid_i         (cpl_valid),
    .cpl_i               (cpl),
    .fatal_i             (fatal),
    .slot_cmd_valid_o    (slot_cmd_valid),
    .slot_cmd_op_o       (slot_cmd_op),
    .slot_cmd_slot_o     (slot_cmd_slot),
    .slot_cmd_addr_o     (slot_cmd_addr),
    .slot_cmd_rsp_valid_i(slot_cmd_rsp_valid),
    .slot_cmd_rsp_i      (slot_cmd_rsp),
    .slot_info_i         (slot_info),
    .slot_load_result_i  (slot_load_result),
    .slot_refs_i         (slot_refs),
    .load_busy_i         (load_busy),
    .evt_slot_done_i     (evt_slot_done),
    .evt_slot_empty_i    (evt_slot_empty),
    .seq_idle_i          (seq_idle),
    .perf_mxu_busy_i     (mxu_busy),
    .perf_class_i        (perf_class),
    .perf_dw_wait_i      (dw_wait)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard and random source
  // ---------------------------------------------------------------------------
  int unsigned passed;
  int unsigned failed;
  int unsigned cycle;
  int unsigned seed_state;

  function automatic int unsigned rnd(int unsigned range);
    seed_state = seed_state ^ (seed_state << 13);
    seed_state = seed_state ^ (seed_state >> 17);
    seed_state = seed_state ^ (seed_state << 5);
    return (range == 0) ? 0 : (seed_state % range);
  endfunction

  function automatic bit chance(int unsigned percent);
    return rnd(100) < percent;
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("[%0d] FAIL %s", cycle, what);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference model of the register map
  // ---------------------------------------------------------------------------
  bit                 m_enable;
  logic        [39:0] m_sq_base;
  logic        [39:0] m_cq_base;
  logic        [39:0] m_model;
  int unsigned        m_sq_size;
  int unsigned        m_sq_tail;
  int unsigned        m_cq_size;
  int unsigned        m_cq_head;
  logic        [ 5:0] m_events;
  logic        [ 5:0] m_event_en;
  logic        [31:0] m_counter      [14];
  bit                 m_slot_pending;
  logic        [ 1:0] m_slot_result;
  int unsigned        m_beam_staged;
  int unsigned        m_beam_active;
  int unsigned        m_mad_staged;
  int unsigned        m_mad_active;
  bit                 m_sq_reset;
  bit                 m_cq_reset;
  bit                 m_enable_rise;
  bit                 m_sq_reset_seen;
  bit                 m_cq_reset_seen;
  bit                 m_enable_rise_seen;
  bit                 m_slot_pulse;
  bit                 m_bad_op;
  bit                 m_bad_op_now;
  logic        [ 2:0] m_slot_op;
  logic        [ 7:0] m_slot_slot;

  task automatic model_reset();
    m_enable       = 0;
    m_sq_base      = '0;
    m_cq_base      = '0;
    m_model        = '0;
    m_sq_size      = 0;
    m_sq_tail      = 0;
    m_cq_size      = 0;
    m_cq_head      = 0;
    m_events       = '0;
    m_event_en     = '0;
    m_slot_pending = 0;
    m_slot_result  = '0;
    m_beam_staged  = 8;
    m_beam_active  = 8;
    m_mad_staged   = 1;
    m_mad_active   = 1;
    m_sq_reset     = 0;
    m_cq_reset     = 0;
    m_enable_rise  = 0;
    m_sq_reset_seen    = 0;
    m_cq_reset_seen    = 0;
    m_enable_rise_seen = 0;
    m_slot_pulse   = 0;
    m_bad_op       = 0;
    m_bad_op_now   = 0;
    m_slot_op      = '0;
    m_slot_slot    = '0;
    for (int i = 0; i < 14; i++) begin
      m_counter[i] = '0;
    end
  endtask

  // Apply one accepted write; returns the response it must get
  function automatic bit block_idle();
    return !cmd_busy && dma_idle && seq_idle && !load_busy;
  endfunction

  function automatic logic [1:0] ring_top_refusal();
    ring_top_seen++;
    return AxiRespSlverr;
  endfunction

  function automatic bit ring_fits(logic [39:0] base, int unsigned size);
    return longint'(base) + 32 * longint'(size) <= 64'h100_0000_0000;
  endfunction

  function automatic logic [1:0] model_write(logic [31:0] addr, logic [31:0] data, logic [3:0] strb,
                                             ref logic [13:0] clear, ref logic [5:0] w1c);
    logic [11:0] off;
    bit          size_ok;
    bit          locked;
    off     = addr[11:0];
    locked  = m_enable || !block_idle();
    size_ok = (data[15:0] >= 2 && data[15:0] <= 32768);
    if (addr[1:0] != 0 || strb != 4'hF) begin
      return AxiRespSlverr;
    end
    case (off)
      12'h014: begin
        m_enable_rise = data[0] && !m_enable;
        m_enable      = data[0];
      end
      12'h020: w1c = data[5:0];
      12'h024: m_event_en = data[5:0];
      12'h028: clear = data[13:0];
      12'h030: begin
        if (locked) return AxiRespSlverr;
        if (!ring_fits({m_sq_base[39:32], data[31:5], 5'd0}, m_sq_size)) return ring_top_refusal();
        m_sq_base[31:5] = data[31:5];
      end
      12'h034: begin
        if (locked) return AxiRespSlverr;
        if (!ring_fits({data[7:0], m_sq_base[31:0]}, m_sq_size)) return ring_top_refusal();
        m_sq_base[39:32] = data[7:0];
      end
      12'h038: begin
        if (locked || !size_ok) return AxiRespSlverr;
        if (!ring_fits(m_sq_base, data[15:0])) return ring_top_refusal();
        m_sq_size  = data[15:0];
        m_sq_tail  = 0;
        m_sq_reset = 1;
      end
      12'h03C: begin
        if (data[15:0] >= m_sq_size) return AxiRespSlverr;
        m_sq_tail = data[15:0];
      end
      12'h050: begin
        if (locked) return AxiRespSlverr;
        if (!ring_fits({m_cq_base[39:32], data[31:5], 5'd0}, m_cq_size)) return ring_top_refusal();
        m_cq_base[31:5] = data[31:5];
      end
      12'h054: begin
        if (locked) return AxiRespSlverr;
        if (!ring_fits({data[7:0], m_cq_base[31:0]}, m_cq_size)) return ring_top_refusal();
        m_cq_base[39:32] = data[7:0];
      end
      12'h058: begin
        if (locked || !size_ok) return AxiRespSlverr;
        if (!ring_fits(m_cq_base, data[15:0])) return ring_top_refusal();
        m_cq_size  = data[15:0];
        m_cq_head  = 0;
        m_cq_reset = 1;
      end
      12'h05C: begin
        if (data[15:0] >= m_cq_size) return AxiRespSlverr;
        m_cq_head = data[15:0];
      end
      12'h070: begin
        m_slot_pending = 1;
        if (data[2:0] < 1 || data[2:0] > 5) begin
          m_bad_op = 1;
        end else if (data[2:0] == 1 && longint'(m_model) + ModelImageBytes > 64'h100_0000_0000) begin
          m_bad_op = 1;
          load_top_seen++;
        end else begin
          m_slot_pulse = 1;
        end
        m_slot_op      = data[2:0];
        m_slot_slot    = data[15:8];
      end
      12'h078: m_model[31:5] = data[31:5];
      12'h07C: m_model[39:32] = data[7:0];
      12'h0A0: begin
        if (data[5:0] == 0 || data[5:0] > Cfg.MaxBeam) return AxiRespSlverr;
        m_beam_staged = data[5:0];
      end
      12'h0A4: begin
        if (data[15:0] == 0) return AxiRespSlverr;
        m_mad_staged = data[15:0];
      end
      12'h0A8: begin
        if (data[0]) begin
          m_beam_active = m_beam_staged;
          m_mad_active  = m_mad_staged;
        end
      end
      default: return AxiRespSlverr;
    endcase
    return AxiRespOkay;
  endfunction

  // Value and response of a read decoded now
  function automatic logic [33:0] model_read(logic [31:0] addr);
    logic [11:0] off;
    logic [31:0] v;
    off = addr[11:0];
    if (addr[1:0] != 0) begin
      return {AxiRespSlverr, 32'd0};
    end
    case (off)
      12'h000: v = 32'h4347_4E01;
      12'h004: v = {8'(Cfg.NumLanes), 8'(Cfg.NumSlots), 8'(Cfg.SpadBanks), 8'(Cfg.ArrayDim)};
      12'h008: v = Cfg.SpadBytes;
      12'h00C: v = {8'(Cfg.RawAreas), 8'(Cfg.RobDepth), 8'(Cfg.MaxLayers), 8'(Cfg.MaxBeam)};
      12'h010: v = {16'(Cfg.MaxFrames), 16'(Cfg.MaxSamples)};
      12'h014: v = 32'(m_enable);
      12'h018: v = {29'd0, load_busy, halted && !m_enable_rise_seen, block_idle()};
      12'h01C: v = 32'(err_index);
      12'h020: v = 32'(m_events);
      12'h024: v = 32'(m_event_en);
      12'h028: v = 0;
      12'h030: v = {m_sq_base[31:5], 5'd0};
      12'h034: v = 32'(m_sq_base[39:32]);
      12'h038: v = m_sq_size;
      12'h03C: v = m_sq_tail;
      12'h040: v = m_sq_reset_seen ? 0 : 32'(sq_head);
      12'h050: v = {m_cq_base[31:5], 5'd0};
      12'h054: v = 32'(m_cq_base[39:32]);
      12'h058: v = m_cq_size;
      12'h05C: v = m_cq_head;
      12'h060: v = m_cq_reset_seen ? 0 : 32'(cq_tail);
      12'h070: v = 0;
      12'h074: v = {m_slot_pending, 29'd0, m_slot_result};
      12'h078: v = {m_model[31:5], 5'd0};
      12'h07C: v = 32'(m_model[39:32]);
      12'h0A0: v = m_beam_staged;
      12'h0A4: v = m_mad_staged;
      12'h0A8: v = 0;
      12'h0AC: v = m_beam_active;
      12'h0B0: v = m_mad_active;
      default: begin
        if (off >= 12'h080 && off < 12'h080 + 12'(4 * NumSlots)) begin
          int unsigned s;
          s = (off - 12'h080) / 4;
          v = 32'(slot_info[s].state) | (32'(slot_info[s].verified) << 2) |
              (32'(slot_load_result[s]) << 4) | (32'(slot_refs[s]) << 8);
        end else if (off >= 12'h100 && off < 12'h100 + 12'(4 * 14)) begin
          v = m_counter[(off-12'h100)/4];
        end else begin
          return {AxiRespSlverr, 32'd0};
        end
      end
    endcase
    return {AxiRespOkay, v};
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  localparam logic [11:0] Offsets[40] = '{
      12'h000,
      12'h004,
      12'h008,
      12'h00C,
      12'h010,
      12'h014,
      12'h018,
      12'h01C,
      12'h020,
      12'h024,
      12'h028,
      12'h02C,
      12'h030,
      12'h034,
      12'h038,
      12'h03C,
      12'h040,
      12'h044,
      12'h050,
      12'h054,
      12'h058,
      12'h05C,
      12'h060,
      12'h070,
      12'h074,
      12'h078,
      12'h07C,
      12'h080,
      12'h084,
      12'h08C,
      12'h090,
      12'h0A0,
      12'h0A4,
      12'h0A8,
      12'h0AC,
      12'h0B0,
      12'h100,
      12'h120,
      12'h134,
      12'h138
  };

  function automatic logic [31:0] pick_addr();
    logic [31:0] addr;
    addr = 32'(Offsets[rnd(40)]);
    if (chance(3)) begin
      addr[1:0] = 2'(1 + rnd(3));
    end
    return addr;
  endfunction

  function automatic logic [31:0] pick_data(logic [31:0] addr);
    case (rnd(
        7
    ))
      0: return $urandom();
      1: return 32'(rnd(4));
      2: return 32'(rnd(40));
      3: return (m_sq_size > 0 && chance(50)) ? 32'(rnd(m_sq_size + 1)) : 32'(rnd(m_cq_size + 1));
      4: return chance(50) ? 32'd32768 + 32'(rnd(3)) - 32'd1 : 32'h0001_0000 - 32'(rnd(2));
      5: begin
        // Ring and model image addresses near 2^40
        if (addr[11:0] inside {12'h034, 12'h054, 12'h07C}) return chance(80) ? 32'hFF : 32'hFE;
        if (addr[11:0] inside {12'h030, 12'h050, 12'h078}) return 32'hFFFF_FFE0 - 32'(rnd(48)) * 32;
        return 32'(rnd(40));
      end
      default: return (addr[11:0] == 12'h070) ? {16'd0, 8'(rnd(6)), 5'd0, 3'(rnd(8))} : 32'h3F;
    endcase
  endfunction

  bit                 aw_fired;
  bit                 w_fired;
  bit                 ar_fired;
  bit                 b_fired;
  bit                 r_fired;
  logic        [31:0] pend_waddr;
  logic        [31:0] pend_wdata;
  logic        [ 3:0] pend_wstrb;
  bit                 wr_pending;
  logic        [ 1:0] b_exp           [$];
  logic        [33:0] r_exp           [$];
  logic        [31:0] r_addr_pending  [$];
  int unsigned        slot_rsp_delay;
  bit                 slot_rsp_armed;
  int unsigned        same_cycle_hits;
  int unsigned        bad_ops_seen;
  int unsigned        ring_top_seen;
  int unsigned        load_top_seen;
  int unsigned        cmd_pulses;

  task automatic drive();
    // Write address and data, presented independently
    if (aw_fired) begin
      req.aw_valid = 1'b0;
    end
    if (w_fired) begin
      req.w_valid = 1'b0;
    end
    if (!req.aw_valid && !req.w_valid && chance(30)) begin
      logic [31:0] addr;
      addr         = pick_addr();
      req.aw.addr  = addr;
      req.w.data   = pick_data(addr);
      req.w.strb   = chance(95) ? 4'hF : 4'(rnd(16));
      req.aw_valid = chance(70);
      req.w_valid  = !req.aw_valid || chance(70);
    end else begin
      if (!req.aw_valid && !aw_fired && req.w_valid && chance(50)) begin
        req.aw_valid = 1'b1;
      end
      if (!req.w_valid && !w_fired && req.aw_valid && chance(50)) begin
        req.w_valid = 1'b1;
      end
    end
    if (ar_fired) begin
      req.ar_valid = 1'b0;
    end
    if (!req.ar_valid && chance(30)) begin
      req.ar.addr  = chance(30) ? req.aw.addr : pick_addr();
      req.ar_valid = 1'b1;
    end
    req.b_ready     = chance(70);
    req.r_ready     = chance(70);

    // Block-side inputs
    cpl_valid       = chance(10);
    cpl             = '0;
    cpl.status      = 8'(rnd(6));
    cpl.flags       = 8'(rnd(4));
    cpl.saturations = 16'(chance(50) ? rnd(5) : rnd(65536));
    cpl.tag         = $urandom();
    fatal           = chance(2);
    evt_slot_done   = chance(2);
    evt_slot_empty  = chance(2);
    perf_class      = 2'(rnd(4));
    mxu_busy        = chance(60);
    dw_wait         = chance(20);
    if (chance(5)) begin
      sq_head   = 16'(rnd(65536));
      cq_tail   = 16'(rnd(65536));
      err_index = 16'(rnd(65536));
      halted    = chance(20);
      cmd_busy  = chance(50);
      dma_idle  = chance(50);
      seq_idle  = chance(50);
      load_busy = chance(30);
      if (chance(50)) begin
        cmd_busy  = 0;
        dma_idle  = 1;
        seq_idle  = 1;
        load_busy = 0;
      end
      for (int s = 0; s < int'(NumSlots); s++) begin
        slot_info[s]          = '0;
        slot_info[s].state    = cgn_slot_state_e'(rnd(4));
        slot_info[s].verified = chance(50);
        slot_info[s].layers   = 6'(rnd(33));
        slot_load_result[s]   = cgn_load_result_e'(rnd(7));
        slot_refs[s]          = 5'(rnd(17));
      end
    end

    // Slot command responder, one or two cycles after the pulse
    slot_cmd_rsp_valid = 1'b0;
    if (slot_rsp_armed) begin
      if (slot_rsp_delay == 0) begin
        slot_cmd_rsp_valid = 1'b1;
        slot_cmd_rsp       = cgn_cmd_result_e'(rnd(4));
        slot_rsp_armed     = 0;
      end else begin
        slot_rsp_delay--;
      end
    end
  endtask

  task automatic sample ();
    logic [13:0] clear;
    logic [ 5:0] w1c;
    logic [ 5:0] set;
    logic [31:0] inc       [14];
    bit          write_now;
    bit          read_now;

    // Outputs reflect the model after the previous edge
    check(enable == m_enable && sq_base == m_sq_base && cq_base == m_cq_base, "ring base and enable outputs");
    check(sq_size == 16'(m_sq_size) && sq_tail == 16'(m_sq_tail), "submission ring outputs");
    check(cq_size == 16'(m_cq_size) && cq_head == 16'(m_cq_head), "completion ring outputs");
    check(sq_reset == m_sq_reset && cq_reset == m_cq_reset, "ring reset pulses");
    check(beam == 6'(m_beam_active) && mad_floor == 16'(m_mad_active), "committed shadow outputs");
    check(irq == |(m_events & m_event_en), "interrupt level");
    check(slot_cmd_valid == m_slot_pulse, "slot command pulse");
    if (slot_cmd_valid) begin
      check(
          slot_cmd_op == cgn_slot_cmd_e'(m_slot_op) && slot_cmd_slot == m_slot_slot &&
            slot_cmd_addr == m_model,
          "slot command payload");
      slot_rsp_armed = 1;
      slot_rsp_delay = rnd(2);
    end
    m_sq_reset_seen    = m_sq_reset;
    m_cq_reset_seen    = m_cq_reset;
    m_enable_rise_seen = m_enable_rise;
    m_sq_reset         = 0;
    m_cq_reset         = 0;
    m_enable_rise      = 0;
    m_slot_pulse       = 0;
    m_bad_op_now = m_bad_op;
    m_bad_op     = 0;

    // Reads accepted at the previous edge are decoded now
    while (r_addr_pending.size() != 0) begin
      r_exp.push_back(model_read(r_addr_pending.pop_front()));
    end

    // Handshakes at the coming edge
    aw_fired  = req.aw_valid && rsp.aw_ready;
    w_fired   = req.w_valid && rsp.w_ready;
    ar_fired  = req.ar_valid && rsp.ar_ready;
    b_fired   = rsp.b_valid && req.b_ready;
    r_fired   = rsp.r_valid && req.r_ready;
    write_now = aw_fired && w_fired;
    read_now  = ar_fired;
    check(aw_fired == w_fired, "address and data taken together");
    if (read_now && req.aw_valid && req.w_valid) begin
      check(write_now, "a read never passes a write presented with it");
      same_cycle_hits += write_now;
    end

    if (b_fired) begin
      if (b_exp.size() == 0) begin
        check(0, "write response expected");
      end else begin
        logic [1:0] exp;
        exp = b_exp.pop_front();
        check(rsp.b_resp == exp, $sformatf("write response, got %0d want %0d", rsp.b_resp, exp));
      end
    end
    if (r_fired) begin
      if (r_exp.size() == 0) begin
        check(0, "read response expected");
      end else begin
        logic [33:0] exp;
        exp = r_exp.pop_front();
        check({rsp.r.resp, rsp.r.data} == exp, $sformatf(
              "read data, got %0d %h want %0d %h", rsp.r.resp, rsp.r.data, exp[33:32], exp[31:0]));
      end
    end

    // Model update for the coming edge: writes first, then events and counters
    clear = '0;
    w1c   = '0;
    if (write_now) begin
      b_exp.push_back(model_write(req.aw.addr, req.w.data, req.w.strb, clear, w1c));
    end
    if (read_now) begin
      r_addr_pending.push_back(req.ar.addr);
    end

    set    = '0;
    set[0] = cpl_valid;
    set[1] = cpl_valid && cpl.status != 0;
    set[2] = fatal;
    set[3] = evt_slot_done;
    set[4] = (slot_cmd_rsp_valid && slot_cmd_rsp != CmdResultOk) || m_bad_op_now;
    set[5] = evt_slot_empty;
    m_events = (m_events & ~w1c) | set;

    for (int i = 0; i < 14; i++) begin
      inc[i] = 0;
    end
    if (cpl_valid) begin
      if (cpl.status < 5) begin
        inc[cpl.status] = 1;
      end
      inc[6] = 32'(cpl.saturations);
      inc[7] = 32'(cpl.flags[1]);
    end
    inc[5]  = 32'((slot_cmd_rsp_valid && slot_cmd_rsp != CmdResultOk) || m_bad_op_now);
    inc[8]  = 1;
    inc[9]  = 32'(perf_class[0]);
    inc[10] = 32'(perf_class[0] && mxu_busy);
    inc[11] = 32'(perf_class[1]);
    inc[12] = 32'(perf_class[1] && mxu_busy);
    inc[13] = 32'(dw_wait);
    for (int i = 0; i < 14; i++) begin
      m_counter[i] = (clear[i] ? 32'd0 : m_counter[i]) + inc[i];
    end
    if (slot_cmd_rsp_valid) begin
      m_slot_pending = 0;
      m_slot_result  = slot_cmd_rsp;
    end
    if (m_bad_op_now) begin
      m_slot_pending = 0;
      m_slot_result  = CmdResultRange;
      bad_ops_seen++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed checks
  // ---------------------------------------------------------------------------
  localparam logic [11:0] OffCtrl      = 12'h014;
  localparam logic [11:0] OffStatus    = 12'h018;
  localparam logic [11:0] OffEvents    = 12'h020;
  localparam logic [11:0] OffEventEn   = 12'h024;
  localparam logic [11:0] OffClear     = 12'h028;
  localparam logic [11:0] OffSqBaseLo  = 12'h030;
  localparam logic [11:0] OffSqBaseHi  = 12'h034;
  localparam logic [11:0] OffSqSize    = 12'h038;
  localparam logic [11:0] OffSqTail    = 12'h03C;
  localparam logic [11:0] OffSqHead    = 12'h040;
  localparam logic [11:0] OffCqBaseLo  = 12'h050;
  localparam logic [11:0] OffCqBaseHi  = 12'h054;
  localparam logic [11:0] OffCqSize    = 12'h058;
  localparam logic [11:0] OffCqHead    = 12'h05C;
  localparam logic [11:0] OffCqTail    = 12'h060;
  localparam logic [11:0] OffSlotCmd   = 12'h070;
  localparam logic [11:0] OffSlotResult = 12'h074;
  localparam logic [11:0] OffModelLo   = 12'h078;
  localparam logic [11:0] OffModelHi   = 12'h07C;
  localparam logic [11:0] OffBeam      = 12'h0A0;
  localparam logic [11:0] OffMad       = 12'h0A4;
  localparam logic [11:0] OffCommit    = 12'h0A8;
  localparam logic [11:0] OffBeamAct   = 12'h0AC;
  localparam logic [11:0] OffCycles    = 12'h120;
  localparam int unsigned RspTimeout   = 8;

  function automatic void inputs_idle();
    cmd_busy  = 0;
    dma_idle  = 1;
    seq_idle  = 1;
    load_busy = 0;
    halted    = 0;
    sq_head   = 0;
    cq_tail   = 0;
  endfunction

  // Called just after a negedge. The write and the read are presented together
  // and both must be taken at the coming edge.
  task automatic lite_pair(string what, bit do_write, logic [11:0] waddr, logic [31:0] wdata,
                           bit do_read, logic [11:0] raddr, output logic [1:0] bresp,
                           output logic [31:0] rdata, output logic [1:0] rresp);
    bit got_b;
    bit got_r;
    req.aw_valid = do_write;
    req.aw.addr  = 32'(waddr);
    req.w_valid  = do_write;
    req.w.data   = wdata;
    req.w.strb   = 4'hF;
    req.ar_valid = do_read;
    req.ar.addr  = 32'(raddr);
    req.b_ready  = 1'b1;
    req.r_ready  = 1'b1;
    #1;
    check((!do_write || (rsp.aw_ready && rsp.w_ready)) && (!do_read || rsp.ar_ready),
          {what, ": taken in the cycle it is presented"});
    @(negedge clk);
    req.aw_valid = 1'b0;
    req.w_valid  = 1'b0;
    req.ar_valid = 1'b0;
    got_b        = !do_write;
    got_r        = !do_read;
    bresp        = AxiRespOkay;
    rdata        = '0;
    rresp        = AxiRespOkay;
    for (int waited = 0; waited < RspTimeout && !(got_b && got_r); waited++) begin
      #1;
      if (!got_b && rsp.b_valid) begin
        got_b = 1;
        bresp = rsp.b_resp;
      end
      if (!got_r && rsp.r_valid) begin
        got_r = 1;
        rdata = rsp.r.data;
        rresp = rsp.r.resp;
      end
      @(negedge clk);
    end
    check(got_b && got_r, {what, ": response received"});
  endtask

  task automatic lite_write(string what, logic [11:0] addr, logic [31:0] data, logic [1:0] want);
    logic [ 1:0] bresp;
    logic [31:0] rdata;
    logic [ 1:0] rresp;
    lite_pair(what, 1, addr, data, 0, '0, bresp, rdata, rresp);
    check(bresp == want, $sformatf("%s: write response %0d, want %0d", what, bresp, want));
  endtask

  task automatic lite_read(string what, logic [11:0] addr, logic [31:0] want);
    logic [ 1:0] bresp;
    logic [31:0] rdata;
    logic [ 1:0] rresp;
    lite_pair(what, 0, '0, '0, 1, addr, bresp, rdata, rresp);
    check(rresp == AxiRespOkay && rdata == want,
          $sformatf("%s: read %0d %h, want 0 %h", what, rresp, rdata, want));
  endtask

  // Write and read in the same cycle; the read must see the value after the write
  task automatic same_cycle(string what, logic [11:0] waddr, logic [31:0] wdata, logic [11:0] raddr,
                            logic [31:0] want);
    logic [ 1:0] bresp;
    logic [31:0] rdata;
    logic [ 1:0] rresp;
    lite_pair(what, 1, waddr, wdata, 1, raddr, bresp, rdata, rresp);
    check(bresp == AxiRespOkay, $sformatf("%s: write response %0d", what, bresp));
    check(rresp == AxiRespOkay && rdata == want,
          $sformatf("%s: read %0d %h, want 0 %h", what, rresp, rdata, want));
  endtask

  // Reset held for some cycles with every request valid, then released at a negedge
  task automatic reset_with_requests(logic [11:0] addr);
    @(negedge clk);
    rst_n        = 1'b0;
    req.aw_valid = 1'b1;
    req.aw.addr  = 32'(addr);
    req.w_valid  = 1'b1;
    req.w.data   = 32'h3F;
    req.w.strb   = 4'hF;
    req.ar_valid = 1'b1;
    req.ar.addr  = 32'(addr);
    req.b_ready  = 1'b1;
    req.r_ready  = 1'b1;
    for (int held = 0; held < 4; held++) begin
      #1;
      check(!rsp.aw_ready && !rsp.w_ready && !rsp.ar_ready, "no transfer taken in reset");
      check(!rsp.b_valid && !rsp.r_valid && !slot_cmd_valid, "no response or command in reset");
      @(negedge clk);
    end
    req.aw_valid = 1'b0;
    req.w_valid  = 1'b0;
    req.ar_valid = 1'b0;
    rst_n        = 1'b1;
  endtask

  task automatic directed();
    inputs_idle();

    // Read in the first cycle after reset
    reset_with_requests(OffEventEn);
    lite_read("first-cycle read", 12'h000, 32'h4347_4E01);

    // Write in the first cycle after reset
    reset_with_requests(OffEventEn);
    lite_write("first-cycle write", OffEventEn, 32'h2A, AxiRespOkay);
    lite_read("first-cycle write read back", OffEventEn, 32'h2A);

    // Write and read of one register in the first cycle after reset
    reset_with_requests(OffEventEn);
    same_cycle("first-cycle write and read", OffEventEn, 32'h15, OffEventEn, 32'h15);

    // Same register, same cycle
    same_cycle("same register EVENT_EN", OffEventEn, 32'h2A, OffEventEn, 32'h2A);
    same_cycle("same register BEAM_WIDTH", OffBeam, 32'd5, OffBeam, 32'd5);
    same_cycle("same register CTRL", OffCtrl, 32'd1, OffCtrl, 32'd1);
    lite_write("disable", OffCtrl, 32'd0, AxiRespOkay);

    // Different registers, same cycle, where the write changes the register read
    lite_write("SQ_SIZE", OffSqSize, 32'd16, AxiRespOkay);
    lite_write("SQ_TAIL", OffSqTail, 32'd9, AxiRespOkay);
    same_cycle("SQ_SIZE clears SQ_TAIL", OffSqSize, 32'd16, OffSqTail, 32'd0);
    sq_head = 16'd7;
    same_cycle("SQ_SIZE clears SQ_HEAD", OffSqSize, 32'd16, OffSqHead, 32'd0);
    lite_read("SQ_HEAD from the command unit", OffSqHead, 32'd7);
    lite_write("CQ_SIZE", OffCqSize, 32'd8, AxiRespOkay);
    lite_write("CQ_HEAD", OffCqHead, 32'd3, AxiRespOkay);
    same_cycle("CQ_SIZE clears CQ_HEAD", OffCqSize, 32'd8, OffCqHead, 32'd0);
    cq_tail = 16'd5;
    same_cycle("CQ_SIZE clears CQ_TAIL", OffCqSize, 32'd8, OffCqTail, 32'd0);
    lite_read("CQ_TAIL from the command unit", OffCqTail, 32'd5);
    same_cycle("COUNTER_CLEAR of CYCLES", OffClear, 32'h100, OffCycles, 32'd1);
    lite_write("staged beam width", OffBeam, 32'd3, AxiRespOkay);
    same_cycle("COMMIT", OffCommit, 32'd1, OffBeamAct, 32'd3);
    halted = 1'b1;
    same_cycle("ENABLE clears HALTED", OffCtrl, 32'd1, OffStatus, 32'd1);
    halted = 1'b0;
    lite_write("disable", OffCtrl, 32'd0, AxiRespOkay);

    // Different registers, same cycle, unrelated
    same_cycle("MAD_FLOOR with BEAM_WIDTH", OffMad, 32'd77, OffBeam, 32'd3);
    same_cycle("BEAM_WIDTH with MAD_FLOOR", OffBeam, 32'd4, OffMad, 32'd77);

    // Ring registers while work is outstanding: refused, no effect
    lite_write("SQ_BASE_LO set", OffSqBaseLo, 32'h1000, AxiRespOkay);
    lite_write("CQ_BASE_LO set", OffCqBaseLo, 32'h2000, AxiRespOkay);
    for (int cause = 0; cause < 5; cause++) begin
      string name;
      inputs_idle();
      case (cause)
        0: begin
          name = "ENABLE set";
          lite_write("enable", OffCtrl, 32'd1, AxiRespOkay);
        end
        1: begin
          name     = "command unit busy";
          cmd_busy = 1;
        end
        2: begin
          name     = "AXI outstanding";
          dma_idle = 0;
        end
        3: begin
          name     = "sequencer busy";
          seq_idle = 0;
        end
        default: begin
          name      = "load running";
          load_busy = 1;
        end
      endcase
      lite_write({name, ": SQ_BASE_LO"}, OffSqBaseLo, 32'h3000, AxiRespSlverr);
      lite_write({name, ": SQ_BASE_HI"}, OffSqBaseHi, 32'h12, AxiRespSlverr);
      lite_write({name, ": SQ_SIZE"}, OffSqSize, 32'd4, AxiRespSlverr);
      lite_write({name, ": CQ_BASE_LO"}, OffCqBaseLo, 32'h4000, AxiRespSlverr);
      lite_write({name, ": CQ_BASE_HI"}, OffCqBaseHi, 32'h34, AxiRespSlverr);
      lite_write({name, ": CQ_SIZE"}, OffCqSize, 32'd4, AxiRespSlverr);
      check(sq_base == 40'h1000 && sq_size == 16'd16 && cq_base == 40'h2000 && cq_size == 16'd8,
            {name, ": ring outputs unchanged"});
      lite_read({name, ": SQ_BASE_LO unchanged"}, OffSqBaseLo, 32'h1000);
      lite_read({name, ": SQ_SIZE unchanged"}, OffSqSize, 32'd16);
      lite_read({name, ": CQ_BASE_LO unchanged"}, OffCqBaseLo, 32'h2000);
      lite_read({name, ": CQ_SIZE unchanged"}, OffCqSize, 32'd8);
      if (cause == 0) begin
        lite_write("disable", OffCtrl, 32'd0, AxiRespOkay);
      end
    end
    inputs_idle();
    lite_write("idle: SQ_BASE_LO", OffSqBaseLo, 32'h3000, AxiRespOkay);
    lite_write("idle: CQ_SIZE", OffCqSize, 32'd4, AxiRespOkay);
    lite_read("idle: SQ_BASE_LO taken", OffSqBaseLo, 32'h3000);
    lite_read("idle: CQ_SIZE taken", OffCqSize, 32'd4);

    ring_top_directed("SQ", OffSqBaseLo, OffSqBaseHi, OffSqSize);
    ring_top_directed("CQ", OffCqBaseLo, OffCqBaseHi, OffCqSize);
    load_top_directed();
    event_cycles_directed();
    req = '0;
  endtask

  function automatic logic [55:0] ring_now(logic [11:0] lo);
    return (lo == OffSqBaseLo) ? {sq_base, sq_size} : {cq_base, cq_size};
  endfunction

  // Both sides of the 2^40 bound for one ring, with each refused write leaving the ring as it was
  task automatic ring_top_directed(string name, logic [11:0] lo, logic [11:0] hi, logic [11:0] size);
    logic [55:0] saved;

    lite_write({name, " top: BASE_LO zero"}, lo, 32'h0, AxiRespOkay);
    lite_write({name, " top: SIZE 2"}, size, 32'd2, AxiRespOkay);
    lite_write({name, " top: BASE_HI 0xFF"}, hi, 32'hFF, AxiRespOkay);
    lite_write({name, " top: BASE_LO ending at 2^40"}, lo, 32'hFFFF_FFC0, AxiRespOkay);
    check(ring_now(lo) == {40'hFF_FFFF_FFC0, 16'd2}, {name, " top: ring of 2 ending at 2^40 taken"});

    saved = ring_now(lo);
    lite_write({name, " top: BASE_LO one beat past"}, lo, 32'hFFFF_FFE0, AxiRespSlverr);
    lite_write({name, " top: SIZE one entry past"}, size, 32'd3, AxiRespSlverr);
    check(ring_now(lo) == saved, {name, " top: refused writes leave the ring"});
    lite_read({name, " top: BASE_LO unchanged"}, lo, 32'hFFFF_FFC0);
    lite_read({name, " top: SIZE unchanged"}, size, 32'd2);

    lite_write({name, " top: BASE_LO lower"}, lo, 32'hFFFF_FF80, AxiRespOkay);
    lite_write({name, " top: SIZE 4 ending at 2^40"}, size, 32'd4, AxiRespOkay);
    lite_write({name, " top: SIZE 5 one entry past"}, size, 32'd5, AxiRespSlverr);
    check(ring_now(lo) == {40'hFF_FFFF_FF80, 16'd4}, {name, " top: ring of 4 ending at 2^40 kept"});

    lite_write({name, " top: BASE_HI 0xFE"}, hi, 32'hFE, AxiRespOkay);
    lite_write({name, " top: BASE_LO last beat of 0xFE"}, lo, 32'hFFFF_FFE0, AxiRespOkay);
    lite_write({name, " top: BASE_HI 0xFF one beat past"}, hi, 32'hFF, AxiRespSlverr);
    check(ring_now(lo) == {40'hFE_FFFF_FFE0, 16'd4}, {name, " top: BASE_HI refusal leaves the ring"});
    lite_read({name, " top: BASE_HI unchanged"}, hi, 32'hFE);

    // Largest ring, ending exactly at 2^40 and one entry past it
    lite_write({name, " top: BASE_LO zero again"}, lo, 32'h0, AxiRespOkay);
    lite_write({name, " top: SIZE 32768"}, size, 32'd32768, AxiRespOkay);
    lite_write({name, " top: BASE_HI 0xFF again"}, hi, 32'hFF, AxiRespOkay);
    lite_write({name, " top: BASE_LO 1 MiB below 2^40"}, lo, 32'hFFF0_0000, AxiRespOkay);
    lite_write({name, " top: BASE_LO one beat higher"}, lo, 32'hFFF0_0020, AxiRespSlverr);
    check(ring_now(lo) == {40'hFF_FFF0_0000, 16'd32768}, {name, " top: largest ring ending at 2^40 kept"});

    // Back to a low ring in the documented order
    lite_write({name, " top: BASE_LO zero to leave"}, lo, 32'h0, AxiRespOkay);
    lite_write({name, " top: SIZE 8"}, size, 32'd8, AxiRespOkay);
    lite_write({name, " top: BASE_HI 0"}, hi, 32'h0, AxiRespOkay);
    lite_write({name, " top: BASE_LO low"}, lo, 32'h8000, AxiRespOkay);
    check(ring_now(lo) == {40'h8000, 16'd8}, {name, " top: ring moved back down"});
  endtask

  // LOAD with the model image ending exactly at 2^40 and one beat past it
  task automatic load_top_directed();
    int unsigned pulses;

    lite_write("LOAD top: SLOT_MODEL_HI", OffModelHi, 32'hFF, AxiRespOkay);
    lite_write("LOAD top: SLOT_MODEL_LO ending at 2^40", OffModelLo, 32'hFFFF_FAE0, AxiRespOkay);
    pulses = cmd_pulses;
    lite_write("LOAD top: LOAD ending at 2^40", OffSlotCmd, 32'h0000_0001, AxiRespOkay);
    repeat (2) @(negedge clk);
    check(cmd_pulses == pulses + 1 && slot_cmd_op == SlotCmdLoad && slot_cmd_addr == 40'hFF_FFFF_FAE0,
          "LOAD top: LOAD ending at 2^40 sent to the slots");
    lite_read("LOAD top: pending", OffSlotResult, 32'h8000_0000);
    slot_cmd_rsp       = CmdResultOk;
    slot_cmd_rsp_valid = 1'b1;
    @(negedge clk);
    slot_cmd_rsp_valid = 1'b0;
    lite_read("LOAD top: answered OK", OffSlotResult, 32'h0);

    lite_write("LOAD top: SLOT_MODEL_LO one beat past", OffModelLo, 32'hFFFF_FB00, AxiRespOkay);
    pulses = cmd_pulses;
    lite_write("LOAD top: LOAD one beat past", OffSlotCmd, 32'h0000_0001, AxiRespOkay);
    repeat (2) @(negedge clk);
    check(cmd_pulses == pulses, "LOAD top: LOAD one beat past not sent to the slots");
    lite_read("LOAD top: answered RANGE", OffSlotResult, 32'(CmdResultRange));

    // Other commands ignore SLOT_MODEL
    pulses = cmd_pulses;
    lite_write("LOAD top: VERIFY with the model address past", OffSlotCmd, 32'h0000_0002, AxiRespOkay);
    repeat (2) @(negedge clk);
    check(cmd_pulses == pulses + 1 && slot_cmd_op == SlotCmdVerify, "LOAD top: VERIFY sent to the slots");
    slot_cmd_rsp       = CmdResultOk;
    slot_cmd_rsp_valid = 1'b1;
    @(negedge clk);
    slot_cmd_rsp_valid = 1'b0;
    lite_read("LOAD top: VERIFY answered OK", OffSlotResult, 32'h0);
  endtask

  // ---------------------------------------------------------------------------
  // Event cycles, Interface Specification section 4.4
  // ---------------------------------------------------------------------------
  // A flag's event counts in its event cycle E: a read whose AR handshake is in E or later shows
  // it, and irq_o follows in E + 1. A write of 1 to the flag in cycle C clears the events of
  // C - 1 and earlier and leaves that of C. The block-side event inputs count in the cycle they
  // are high. A SLOT_CMD write whose AW and W handshake is in cycle C counts in C + 1 when
  // cgn_regs answers it RANGE itself (unknown code, LOAD past 2^40), and in C + 2 when the slots
  // refuse it, because cgn_mtab answers one cycle after the command pulse (its a_rsp_in_time).
  // SLOT_CMD_RESULT shows the answer from the same read as the flag.
  localparam int EvtLagInput   = 0;
  localparam int EvtLagBadOp   = 1;
  localparam int EvtLagRefused = 2;
  localparam int EvtLead       = 2;
  localparam int EvtSpan       = 12;
  localparam int EvtNever      = 1000;

  typedef enum int {
    EvtCauseInput,
    EvtCauseBadOp,
    EvtCauseLoadTop,
    EvtCauseRefused,
    EvtCauseAccepted
  } evt_cause_e;

  typedef struct {
    string       what;
    int          flag;
    evt_cause_e  cause;
    logic [11:0] raddr;
    int          read_at;
    int          clear_at;
  } evt_trial_t;

  evt_trial_t  evt_trials[$];
  int unsigned evt_trials_run;

  function automatic int evt_lag(evt_cause_e cause);
    case (cause)
      EvtCauseInput:   return EvtLagInput;
      EvtCauseBadOp:   return EvtLagBadOp;
      EvtCauseLoadTop: return EvtLagBadOp;
      EvtCauseRefused: return EvtLagRefused;
      default:         return EvtNever;
    endcase
  endfunction

  // The flag during cycle t, with its event in cycle e and a write of 1 to it in cycle c (none
  // when c is negative)
  function automatic bit evt_flag_in(int e, int c, int t);
    return (e < t) && !(c >= 0 && e < c && c < t);
  endfunction

  function automatic string evt_at(string base, int cycle_offset);
    if (cycle_offset == 0) return base;
    if (cycle_offset < 0) return $sformatf("%s - %0d", base, -cycle_offset);
    return $sformatf("%s + %0d", base, cycle_offset);
  endfunction

  function automatic void evt_add(string what, int flag, evt_cause_e cause, logic [11:0] raddr,
                                  int read_at, int clear_at);
    evt_trial_t trial;
    string      base;
    string      reg_name;
    base     = "C";
    reg_name = "SLOT_CMD_RESULT";
    if (cause == EvtCauseInput) base = "P";
    if (raddr == OffEvents) reg_name = "EVENTS";
    trial.flag     = flag;
    trial.cause    = cause;
    trial.raddr    = raddr;
    trial.read_at  = read_at;
    trial.clear_at = clear_at;
    trial.what     = $sformatf("%s, %s read with AR in %s", what, reg_name,
                               evt_at(base, read_at - EvtLead));
    if (clear_at >= 0) trial.what = {trial.what, ", W1C in ", evt_at(base, clear_at - EvtLead)};
    evt_trials.push_back(trial);
  endfunction

  // Reads one cycle before the event cycle and in it, and for the block-side inputs a W1C in the
  // event cycle and one cycle after it, each with a read taken together with the W1C
  function automatic void evt_plan();
    string names[6] = '{"COMPLETION", "ERROR", "FATAL", "SLOT_DONE", "SLOT_REFUSED", "SLOT_EMPTY"};
    for (int flag = 0; flag < 6; flag++) begin
      int e = EvtLead + EvtLagInput;
      if (flag == EvtSlotRefuse) continue;
      for (int d = -1; d <= 0; d++) begin
        evt_add({names[flag], " input pulse in P"}, flag, EvtCauseInput, OffEvents, e + d, -1);
      end
      for (int d = 0; d <= 1; d++) begin
        evt_add({names[flag], " input pulse in P"}, flag, EvtCauseInput, OffEvents, e + d, e + d);
      end
    end
    for (int c = EvtCauseBadOp; c <= EvtCauseAccepted; c++) begin
      evt_cause_e cause = evt_cause_e'(c);
      string      what;
      int         e;
      case (cause)
        EvtCauseBadOp:   what = "SLOT_REFUSED, unknown code written in C";
        EvtCauseLoadTop: what = "SLOT_REFUSED, LOAD past 2^40 written in C";
        EvtCauseRefused: what = "SLOT_REFUSED, refused by the slots, written in C";
        default:         what = "SLOT_REFUSED, accepted by the slots, written in C";
      endcase
      e = EvtLead + ((cause == EvtCauseAccepted) ? EvtLagRefused : evt_lag(cause));
      for (int d = -1; d <= 0; d++) begin
        evt_add(what, EvtSlotRefuse, cause, OffEvents, e + d, -1);
        evt_add(what, EvtSlotRefuse, cause, OffSlotResult, e + d, -1);
      end
    end
  endfunction

  // One trial from just after a negedge, cycles counted from its start. The cause is in cycle
  // EvtLead: an input pulse P, or the AW and W handshake C of a SLOT_CMD write, which the slots
  // answer one cycle after the command pulse. irq_o is compared with the flag in every cycle.
  task automatic evt_trial(evt_trial_t trial);
    int          e = EvtLead + evt_lag(trial.cause);
    bit          pulse_prev = 0;
    bit          got_r = 0;
    logic [31:0] rdata = '0;
    logic [ 1:0] rresp = '0;
    string       irq_got = "";
    string       irq_want = "";
    logic [31:0] want;

    lite_write({trial.what, ": clear every flag"}, OffEvents, 32'h3F, AxiRespOkay);
    lite_write({trial.what, ": enable the flag"}, OffEventEn, 32'(1) << trial.flag, AxiRespOkay);
    lite_read({trial.what, ": EVENTS clear before the trial"}, OffEvents, 32'h0);
    for (int t = 0; t < EvtSpan; t++) begin
      req.aw_valid       = 1'b0;
      req.w_valid        = 1'b0;
      req.ar_valid       = 1'b0;
      req.w.strb         = 4'hF;
      req.b_ready        = 1'b1;
      req.r_ready        = 1'b1;
      cpl_valid          = 1'b0;
      cpl                = '0;
      fatal              = 1'b0;
      evt_slot_done      = 1'b0;
      evt_slot_empty     = 1'b0;
      slot_cmd_rsp_valid = pulse_prev;
      slot_cmd_rsp       = (trial.cause == EvtCauseRefused) ? CmdResultRefused : CmdResultOk;
      if (t == EvtLead) begin
        if (trial.cause == EvtCauseInput) begin
          case (trial.flag)
            EvtCompletion: cpl_valid = 1'b1;
            EvtErrorCpl: begin
              cpl_valid  = 1'b1;
              cpl.status = 8'(StatusBus);
            end
            EvtFatal:    fatal = 1'b1;
            EvtSlotDone: evt_slot_done = 1'b1;
            default:     evt_slot_empty = 1'b1;
          endcase
        end else begin
          // Command code 6, LOAD of slot 2 with SLOT_MODEL past 2^40, or ACTIVATE of slot 2
          req.aw_valid = 1'b1;
          req.w_valid  = 1'b1;
          req.aw.addr  = 32'(OffSlotCmd);
          case (trial.cause)
            EvtCauseBadOp:   req.w.data = 32'h0000_0206;
            EvtCauseLoadTop: req.w.data = 32'h0000_0201;
            default:         req.w.data = 32'h0000_0203;
          endcase
        end
      end
      if (t == trial.clear_at) begin
        req.aw_valid = 1'b1;
        req.w_valid  = 1'b1;
        req.aw.addr  = 32'(OffEvents);
        req.w.data   = 32'(1) << trial.flag;
      end
      if (t == trial.read_at) begin
        req.ar_valid = 1'b1;
        req.ar.addr  = 32'(trial.raddr);
      end
      #1;
      check(!(req.aw_valid && req.w_valid) || (rsp.aw_ready && rsp.w_ready),
            {trial.what, ": write taken in its cycle"});
      check(!req.ar_valid || rsp.ar_ready, {trial.what, ": read taken in its cycle"});
      if (rsp.r_valid && !got_r) begin
        got_r = 1'b1;
        rdata = rsp.r.data;
        rresp = rsp.r.resp;
      end
      pulse_prev = slot_cmd_valid;
      irq_got    = {irq_got, irq ? "1" : "0"};
      irq_want   = {irq_want, evt_flag_in(e, trial.clear_at, t) ? "1" : "0"};
      @(negedge clk);
    end
    slot_cmd_rsp_valid = 1'b0;

    // A read with AR in cycle a is decoded in a + 1
    check(got_r && rresp == AxiRespOkay, {trial.what, ": read answered OKAY"});
    if (trial.raddr == OffEvents) begin
      want = 32'(evt_flag_in(e, trial.clear_at, trial.read_at + 1)) << trial.flag;
      check((rdata & (32'(1) << trial.flag)) == want, $sformatf(
            "%s: flag read %0d, want %0d", trial.what, rdata[trial.flag], want[trial.flag]));
    end else begin
      // Pending until the answer, which is shown from the event cycle of a refusal, and in the
      // same cycle after the write for an accepted command
      int answer = EvtLead + EvtLagRefused;
      case (trial.cause)
        EvtCauseBadOp, EvtCauseLoadTop: begin
          want   = 32'(CmdResultRange);
          answer = EvtLead + EvtLagBadOp;
        end
        EvtCauseRefused: want = 32'(CmdResultRefused);
        default:         want = 32'(CmdResultOk);
      endcase
      if (trial.read_at < answer) begin
        check(rdata[31], $sformatf("%s: read %h, want pending", trial.what, rdata));
      end else begin
        check(rdata == want, $sformatf("%s: read %h, want %h", trial.what, rdata, want));
      end
    end
    check(irq_got == irq_want, $sformatf("%s: irq_o over the trial %s, want %s", trial.what, irq_got,
                                         irq_want));
    evt_trials_run++;
  endtask

  // SLOT_MODEL is left one beat past the highest LOAD address, for the LOAD answered RANGE
  task automatic event_cycles_directed();
    lite_write("event cycles: SLOT_MODEL_HI", OffModelHi, 32'hFF, AxiRespOkay);
    lite_write("event cycles: SLOT_MODEL_LO one beat past", OffModelLo, 32'hFFFF_FB00, AxiRespOkay);
    evt_plan();
    foreach (evt_trials[i]) evt_trial(evt_trials[i]);
    lite_write("event cycles: clear every flag", OffEvents, 32'h3F, AxiRespOkay);
    lite_write("event cycles: enables off", OffEventEn, 32'h0, AxiRespOkay);
  endtask

  always @(posedge clk) begin
    if (rst_n && slot_cmd_valid) cmd_pulses++;
  end

  // ---------------------------------------------------------------------------
  // Clock, reset and main loop
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    seed_state = 32'h2468_ACE1;
    if ($value$plusargs("seed=%d", seed_state)) begin
      seed_state = (seed_state << 1) | 1;
    end
    void'($urandom(seed_state));
    passed             = 0;
    failed             = 0;
    cycle              = 0;
    same_cycle_hits    = 0;
    bad_ops_seen = 0;
    ring_top_seen      = 0;
    load_top_seen      = 0;
    cmd_pulses         = 0;
    evt_trials_run     = 0;
    rst_n              = 1'b0;
    req                = '0;
    cpl_valid          = 0;
    cpl                = '0;
    fatal              = 0;
    evt_slot_done      = 0;
    evt_slot_empty     = 0;
    perf_class         = 0;
    mxu_busy           = 0;
    dw_wait            = 0;
    sq_head            = 0;
    cq_tail            = 0;
    err_index          = 0;
    halted             = 0;
    cmd_busy           = 0;
    dma_idle           = 1;
    seq_idle           = 1;
    load_busy          = 0;
    slot_cmd_rsp_valid = 0;
    slot_cmd_rsp       = CmdResultOk;
    for (int s = 0; s < int'(NumSlots); s++) begin
      slot_info[s]        = '0;
      slot_load_result[s] = LoadResultNone;
      slot_refs[s]        = '0;
    end
    aw_fired = 0;
    w_fired = 0;
    ar_fired = 0;
    slot_rsp_armed = 0;
    slot_rsp_delay = 0;
    model_reset();

    directed();
    reset_with_requests(12'h000);
    req = '0;

    while (cycle < Cycles) begin
      if (cycle != 0) begin
        @(negedge clk);
      end
      cycle++;
      if (cycle > Watchdog) begin
        $fatal(1, "watchdog expired");
      end
      drive();
      #1;
      sample ();
    end

    check(same_cycle_hits != 0, "same-cycle read and write covered");
    check(bad_ops_seen != 0, "unknown slot command covered");
    check(ring_top_seen != 0, "ring register write past 2^40 covered");
    check(load_top_seen != 0, "LOAD past 2^40 covered");
    check(evt_trials_run == 36, $sformatf("event cycle trials run: %0d of 36", evt_trials_run));
    $display("regs event cycle trials: %0d", evt_trials_run);
    $display("regs test done, %0d same-cycle read and write pairs", same_cycle_hits);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) begin
      $fatal(1, "regs test failed");
    end
    $finish;
  end

endmodule
