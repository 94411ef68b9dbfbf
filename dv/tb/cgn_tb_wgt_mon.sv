// =============================================================================
// cgn_tb_wgt_mon.sv
// Dispatch log and per-slot weight isolation check
// =============================================================================

// Monitors look at a few fields of the wide channel structs.
// verilator lint_off UNUSEDSIGNAL
module cgn_tb_wgt_mon
  import cgn_pkg::*;
  import cgn_tb_pkg::*;
#(
    parameter cgn_cfg_t Cfg = CgnDefaultCfg
) (
    input logic            clk_i,
    input logic            rst_ni,
    input longint unsigned cycle_i,
    input logic            chunk_valid_i,
    input logic            chunk_ready_i,
    input cgn_ctx_t        chunk_i,
    input logic            wgt_req_valid_i,
    input logic            wgt_req_ready_i,
    input cgn_dma_req_t    wgt_req_i,
    input cgn_slot_info_t  slot_info_i    [Cfg.NumSlots]
);

  localparam int unsigned NumCtx = 1 << CtxWidth;

  slot_id_t                    ctx_slot_q  [NumCtx];
  logic           [NumCtx-1:0] ctx_live_q;
  cgn_slot_info_t              info;
  logic           [      63:0] req_first;
  logic           [      63:0] req_end;
  logic           [      63:0] image_first;
  logic           [      63:0] image_end;
  logic                        slot_held;
  logic                        in_image;

  // ---------------------------------------------------------------------------
  // Dispatch tracking
  // ---------------------------------------------------------------------------
  initial begin
    ctx_live_q = '0;
    forever begin
      @(posedge clk_i or negedge rst_ni);
      if (!rst_ni) begin
        ctx_live_q = '0;
      end else if (chunk_valid_i && chunk_ready_i) begin
        ctx_slot_q[chunk_i.ctx] = chunk_i.slot;
        ctx_live_q[chunk_i.ctx] = 1'b1;
        ctx_tag[chunk_i.ctx]    = chunk_i.tag;
        ctx_slot[chunk_i.ctx]   = 32'(chunk_i.slot);
        dispatch_log.push_back('{cycle_i, 32'(chunk_i.ctx), chunk_i.tag, 32'(chunk_i.slot)});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Weight request range
  // ---------------------------------------------------------------------------
  always_comb begin
    info = slot_info_i[ctx_slot_q[wgt_req_i.ctx]];
    req_first = 64'(wgt_req_i.addr);
    req_end = req_first + 64'(wgt_req_i.beats) * BeatBytes;
    image_first = 64'(info.weight_addr);
    image_end = image_first + 64'(info.weight_bytes);
    slot_held = (info.state == SlotValid) || (info.state == SlotRetiring);
    in_image    = ctx_live_q[wgt_req_i.ctx] && slot_held && (req_first >= image_first) &&
                  (req_end <= image_end);
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_weight_in_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wgt_req_valid_i && wgt_req_ready_i |-> in_image)
  else
    tb_fail($sformatf(
            "weight request of ctx %0d at %h, %0d beats, outside the image of slot %0d",
            wgt_req_i.ctx,
            wgt_req_i.addr,
            wgt_req_i.beats,
            ctx_slot_q[wgt_req_i.ctx]
            ));
`endif

endmodule
// verilator lint_on UNUSEDSIGNAL
