// =============================================================================
// cgn_tb_slot_mon.sv
// Slot commands, references and per-chunk weight reads
// =============================================================================

// Monitors look at a few fields of the wide channel structs.
// verilator lint_off UNUSEDSIGNAL
module cgn_tb_slot_mon
  import cgn_pkg::*;
  import cgn_tb_pkg::*;
#(
    parameter cgn_cfg_t Cfg = CgnDefaultCfg
) (
    input logic            clk_i,
    input logic            rst_ni,
    input longint unsigned cycle_i,
    input logic            slot_cmd_valid_i,
    input cgn_slot_cmd_e   slot_cmd_op_i,
    input logic     [ 7:0] slot_cmd_slot_i,
    input logic            acq_valid_i,
    input slot_id_t        acq_slot_i,
    input logic            load_busy_i,
    input logic            seq_idle_i,
    input logic            chunk_valid_i,
    input logic            chunk_ready_i,
    input cgn_ctx_t        chunk_i,
    input logic            wgt_req_valid_i,
    input logic            wgt_req_ready_i,
    input cgn_dma_req_t    wgt_req_i,
    input logic            prm_req_valid_i,
    input logic            prm_req_ready_i,
    input cgn_dma_req_t    prm_req_i,
    input cgn_slot_info_t  slot_info_i     [Cfg.NumSlots]
);

  localparam int unsigned NumCtx = 1 << CtxWidth;

  typedef struct {
    longint unsigned cycle;
    int unsigned     slot;
  } acq_rec_t;

  acq_rec_t              acq_wait   [$];
  cgn_ctx_t              chunk_wait [$];
  logic           [31:0] live_tag   [NumCtx];
  int unsigned           live_slot  [NumCtx];
  longint unsigned       live_first [NumCtx];
  longint unsigned       live_end   [NumCtx];
  bit                    live       [NumCtx];
  cgn_slot_info_t        info;

  // Weight area of a slot in the testbench address plan; -1 outside every area
  function automatic int area_of(longint unsigned addr);
    foreach (weight_area_moved[s]) begin
      if (addr >= weight_area_moved[s] && addr < weight_area_moved[s] + WeightStride) return int'(s);
    end
    if (addr < WeightBase || addr >= WeightBase + WeightStride * 64'(Cfg.NumSlots)) return -1;
    return int'((addr - WeightBase) / WeightStride);
  endfunction

  function automatic void bind_chunk(cgn_ctx_t chunk, acq_rec_t acq);
    if (acq.slot != 32'(chunk.slot)) begin
      tb_fail($sformatf("reference taken on slot %0d for the chunk %h of slot %0d", acq.slot,
                        chunk.tag, chunk.slot));
    end
    acquire_cycle[chunk.tag] = acq.cycle;
    dispatch_slot[chunk.tag] = 32'(chunk.slot);
  endfunction

  // Every read of a chunk lies in the weight image its slot had at dispatch.
  function automatic void check_read(cgn_dma_req_t req, string kind);
    longint unsigned first = 64'(req.addr);
    longint unsigned last = first + 64'(req.beats) * BeatBytes;
    int area = area_of(first);
    if (!live[req.ctx]) begin
      tb_fail($sformatf("%s read at %h for context %0d, which holds no chunk", kind, first, req.ctx));
      return;
    end
    if (area != int'(live_slot[req.ctx]) || area_of(last - 1) != area ||
        first < live_first[req.ctx] || last > live_end[req.ctx]) begin
      tb_fail($sformatf("%s read at %h, %0d beats, by chunk %h of slot %0d (area of slot %0d)", kind,
                        first, req.beats, live_tag[req.ctx], live_slot[req.ctx], area));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Logging
  // ---------------------------------------------------------------------------
  initial begin
    cmd_dispatch_hits = 0;
    load_run_hits     = 0;
    foreach (live[i]) live[i] = 0;
    forever begin
      @(posedge clk_i or negedge rst_ni);
      if (!rst_ni) begin
        acq_wait.delete();
        chunk_wait.delete();
        foreach (live[i]) live[i] = 0;
        continue;
      end

      if (slot_cmd_valid_i) begin
        slot_cmd_log.push_back('{cycle_i, 32'(slot_cmd_op_i), 32'(slot_cmd_slot_i)});
        if (acq_valid_i && slot_cmd_slot_i == 8'(acq_slot_i)) cmd_dispatch_hits++;
      end
      if (load_busy_i && !seq_idle_i) load_run_hits++;

      // Reads of the chunks in flight, before a new dispatch reuses a context
      if (wgt_req_valid_i && wgt_req_ready_i) begin
        check_read(wgt_req_i, "weight");
        if (live[wgt_req_i.ctx]) weight_reads[live_tag[wgt_req_i.ctx]]++;
      end
      if (prm_req_valid_i && prm_req_ready_i) begin
        check_read(prm_req_i, "parameter");
        if (live[prm_req_i.ctx]) param_reads[live_tag[prm_req_i.ctx]]++;
      end

      // References and dispatches pair up in ring order.
      if (acq_valid_i) acq_wait.push_back('{cycle_i, 32'(acq_slot_i)});
      if (chunk_valid_i && chunk_ready_i) begin
        info                    = slot_info_i[chunk_i.slot];
        live[chunk_i.ctx]       = 1;
        live_tag[chunk_i.ctx]   = chunk_i.tag;
        live_slot[chunk_i.ctx]  = 32'(chunk_i.slot);
        live_first[chunk_i.ctx] = 64'(info.weight_addr);
        live_end[chunk_i.ctx]   = 64'(info.weight_addr) + 64'(info.weight_bytes);
        if (!(info.state inside {SlotValid, SlotRetiring})) begin
          tb_fail($sformatf("chunk %h dispatched on slot %0d in state %s", chunk_i.tag, chunk_i.slot,
                            info.state.name()));
        end
        weight_reads[chunk_i.tag] = 0;
        param_reads[chunk_i.tag]  = 0;
        chunk_wait.push_back(chunk_i);
      end
      while (acq_wait.size() > 0 && chunk_wait.size() > 0) begin
        bind_chunk(chunk_wait.pop_front(), acq_wait.pop_front());
      end
    end
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
