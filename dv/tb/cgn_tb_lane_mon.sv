// =============================================================================
// cgn_tb_lane_mon.sv
// Decoder lane timing and finish order
// =============================================================================

// Monitors look at a few fields of the wide channel structs.
// verilator lint_off UNUSEDSIGNAL
module cgn_tb_lane_mon
  import cgn_pkg::*;
  import cgn_tb_pkg::*;
#(
    parameter int unsigned Lane = 0
) (
    input logic            clk_i,
    input logic            rst_ni,
    input longint unsigned cycle_i,
    input logic            start_valid_i,
    input logic            start_ready_i,
    input cgn_lane_start_t start_i,
    input logic            bp_we_i,
    input logic            dec_done_valid_i,
    input logic            dec_done_ready_i,
    input logic            done_valid_i,
    input cgn_lane_done_t  done_i
);

  longint unsigned        start_cycles [$];
  int unsigned            start_frames [$];
  logic            [31:0] start_tags   [$];
  longint unsigned        last_done;
  longint unsigned        last_write;
  longint unsigned        max_interval;
  bit                     first_write;

  // A queued start begins decoding when the previous chunk of the lane is decoded.
  initial begin
    last_done    = 0;
    last_write   = 0;
    max_interval = 0;
    first_write  = 1;
    forever begin
      @(posedge clk_i or negedge rst_ni);
      if (!rst_ni) begin
        start_cycles.delete();
        start_frames.delete();
        start_tags.delete();
        last_done = 0;
      end else begin
        if (start_valid_i && start_ready_i) begin
          start_cycles.push_back(cycle_i);
          start_frames.push_back(32'(start_i.frames));
          start_tags.push_back(start_i.chunk.tag);
        end
        // Back-pointer writes of one chunk, one per frame
        if (bp_we_i) begin
          if (!first_write && cycle_i - last_write > max_interval)
            max_interval = cycle_i - last_write;
          last_write  = cycle_i;
          first_write = 0;
        end
        if (dec_done_valid_i && dec_done_ready_i) begin
          if (start_cycles.size() == 0) begin
            tb_fail($sformatf("lane %0d finished decoding with no chunk started", Lane));
          end else begin
            longint unsigned begin_cycle;
            lane_rec_t       rec;
            begin_cycle = start_cycles.pop_front();
            if (last_done > begin_cycle) begin_cycle = last_done;
            rec.lane          = Lane;
            rec.tag           = start_tags.pop_front();
            rec.frames        = start_frames.pop_front();
            rec.decode_cycles = cycle_i - begin_cycle;
            rec.done_cycle    = cycle_i;
            rec.max_interval  = max_interval;
            lane_log.push_back(rec);
          end
          last_done    = cycle_i;
          max_interval = 0;
          first_write  = 1;
        end
        if (done_valid_i) lane_done_tags.push_back(ctx_tag[done_i.ctx]);
      end
    end
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
