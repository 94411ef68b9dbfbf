// =============================================================================
// cgn_mtab_engine.sv
// Model image load and verify engine
// =============================================================================

module cgn_mtab_engine
  import cgn_pkg::*;
#(
  parameter cgn_cfg_t Cfg = CgnBuildCfg
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              start_i,
  input  logic                              start_verify_i,
  input  dram_addr_t                        start_addr_i,
  input  logic             [          31:0] weight_bytes_i,
  input  logic             [          31:0] weight_crc_i,
  input  logic                              prog_ok_i,
  input  logic                              prog_crc_ok_i,
  input  logic                              abort_i,
  output logic                              done_o,
  output cgn_load_result_e                  result_o,
  output logic                              load_req_valid_o,
  output cgn_dma_req_t                      load_req_o,
  input  logic                              load_req_ready_i,
  input  logic                              load_rsp_valid_i,
  // Load reads carry no chunk context
  /* verilator lint_off UNUSEDSIGNAL */
  input  cgn_dma_rdata_t                    load_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                              load_rsp_ready_o,
  output logic                              hdr_we_o,
  output cgn_model_hdr_t                    hdr_o,
  output logic                              prog_we_o,
  output logic             [LayerWidth-1:0] prog_addr_o,
  output cgn_layer_t                        prog_data_o,
  output logic                              qual_we_o,
  output logic             [           2:0] qual_addr_o,
  output logic             [         255:0] qual_data_o,
  output logic                              summary_we_o,
  output logic                              summary_prog_ok_o,
  output logic                              summary_crc_ok_o,
  output sample_cnt_t                       summary_max_samples_o,
  output logic                              wr_req_o
);

  localparam int unsigned MaxLayers = Cfg.MaxLayers;
  localparam int unsigned ImageBeats = ModelImageBytes / BeatBytes;
  localparam int unsigned FirstQualBeat = ModelQualOffset / BeatBytes;
  localparam int unsigned MaxOutstanding = 4;
  localparam int unsigned BurstBeats = 16;
  localparam int unsigned PageBeats = 4096 / BeatBytes;
  localparam int unsigned LeftWidth = 27;
  localparam int unsigned FlushCycles = 8;
  localparam int unsigned BeatIdxWidth = 6;

  typedef logic [LeftWidth-1:0] left_t;
  typedef logic [BeatIdxWidth-1:0] beat_idx_t;

  typedef enum logic [1:0] {
    EngIdle,
    EngRun,
    EngFlush
  } eng_state_e;

  eng_state_e          state_q;
  logic                verify_q;
  logic                bus_err_q;
  logic                aborted_q;
  logic         [31:0] weight_crc_q;
  logic                prog_ok_q;
  logic                prog_crc_ok_q;
  logic         [ 3:0] flush_q;

  // ---------------------------------------------------------------------------
  // Request generation
  // ---------------------------------------------------------------------------
  // Requests are cut to the DMA's 16-beat model load bursts and raised only in a
  // cycle in which the DMA takes them. An abort then leaves no request waiting
  // and no burst of a longer request for the DMA to issue after it.
  dram_addr_t          next_addr_q;
  left_t               req_left_q;
  logic         [ 2:0] outstanding_q;
  logic                req_fire;
  logic                rsp_fire;
  logic                rsp_last;
  logic         [ 7:0] page_room;
  left_t               burst_cap;
  left_t               burst_beats;

  assign req_fire = load_req_valid_o;
  assign rsp_fire = load_rsp_valid_i && load_rsp_ready_o;
  assign rsp_last = rsp_fire && load_rsp_i.last;
  assign page_room = 8'(PageBeats) - 8'(next_addr_q[11:5]);
  assign burst_cap = (page_room < 8'(BurstBeats)) ? left_t'(page_room) : left_t'(BurstBeats);
  assign burst_beats = (req_left_q < burst_cap) ? req_left_q : burst_cap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_left_q    <= '0;
      outstanding_q <= '0;
    end else begin
      if (start_i) begin
        // a verify of a program that failed its checks reads no weights
        if (!start_verify_i) begin
          req_left_q <= left_t'(ImageBeats);
        end else if (prog_ok_i) begin
          req_left_q <= left_t'(weight_bytes_i >> 5);
        end else begin
          req_left_q <= '0;
        end
      end else if (req_fire) begin
        req_left_q <= req_left_q - burst_beats;
      end

      if (req_fire && !rsp_last) begin
        outstanding_q <= outstanding_q + 1'b1;
      end else if (rsp_last && !req_fire) begin
        outstanding_q <= outstanding_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      next_addr_q <= start_addr_i;
    end else if (req_fire) begin
      next_addr_q <= next_addr_q + (dram_addr_t'(burst_beats) << 5);
    end
  end

  assign load_req_valid_o = (state_q == EngRun) && (req_left_q != '0) && !abort_i &&
                            (outstanding_q < 3'(MaxOutstanding)) && load_req_ready_i;
  assign load_req_o.addr  = next_addr_q;
  assign load_req_o.beats = BeatsWidth'(burst_beats);
  assign load_req_o.ctx   = '0;

  // ---------------------------------------------------------------------------
  // Response intake
  // ---------------------------------------------------------------------------
  // A load accepts a beat every other cycle to give the record checker a free
  // cycle for its length chain. Verify streams at the full rate.
  logic              ready_q;
  logic              beat_valid_q;
  logic              beat_err_q;
  beat_idx_t         beat_idx_q;
  beat_idx_t         beat_count_q;
  logic      [255:0] beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b1;
      beat_valid_q <= 1'b0;
      beat_err_q   <= 1'b0;
      beat_idx_q   <= '0;
      beat_count_q <= '0;
    end else begin
      ready_q      <= (state_q == EngRun && !verify_q) ? !ready_q : 1'b1;
      beat_valid_q <= rsp_fire;
      if (start_i) begin
        beat_count_q <= '0;
      end else if (rsp_fire) begin
        beat_err_q   <= load_rsp_i.err;
        beat_idx_q   <= beat_count_q;
        beat_count_q <= (beat_count_q == '1) ? beat_count_q : beat_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_fire) begin
      beat_q <= load_rsp_i.data;
    end
  end

  assign load_rsp_ready_o = ready_q;

  // ---------------------------------------------------------------------------
  // Beat decode
  // ---------------------------------------------------------------------------
  cgn_model_hdr_t                    beat_hdr;
  logic           [             7:0] layers_q;
  logic                              hdr_ok_q;
  logic                              live;
  logic                              is_hdr;
  logic                              is_record;
  logic                              is_qual;
  logic           [BeatIdxWidth-1:0] record_idx;
  logic                              record_used;
  logic                              record_stored;
  logic                              crc_feed;
  logic           [ DramAddrWidth:0] image_end;

  assign beat_hdr = cgn_model_hdr_t'(beat_q);
  assign live = beat_valid_q && !abort_i;
  assign is_hdr = !verify_q && (beat_idx_q == '0);
  assign is_record = !verify_q && (beat_idx_q != '0) && (beat_idx_q < beat_idx_t'(FirstQualBeat));
  assign is_qual       = !verify_q && (beat_idx_q >= beat_idx_t'(FirstQualBeat)) &&
                         (beat_idx_q < beat_idx_t'(ImageBeats));
  assign record_idx = beat_idx_q - 1'b1;
  assign record_used = is_record && (8'(record_idx) < layers_q);
  assign record_stored = is_record && (record_idx < BeatIdxWidth'(MaxLayers));
  assign crc_feed = live && (verify_q || record_used || is_qual);
  assign image_end = {1'b0, beat_hdr.weight_addr[DramAddrWidth-1:0]} +
                     (DramAddrWidth + 1)'(beat_hdr.weight_bytes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layers_q <= '0;
      hdr_ok_q <= 1'b0;
    end else if (start_i) begin
      layers_q <= '0;
      hdr_ok_q <= 1'b0;
    end else if (live && is_hdr) begin
      layers_q <= beat_hdr.layers;
      hdr_ok_q <= (beat_hdr.magic == ModelMagic) &&
                  (beat_hdr.array_dim == 8'(Cfg.ArrayDim)) &&
                  (beat_hdr.layers != '0) &&
                  (beat_hdr.layers <= 8'(MaxLayers)) &&
                  (beat_hdr.weight_bytes[4:0] == '0) &&
                  (beat_hdr.weight_addr[4:0] == '0) &&
                  (beat_hdr.weight_addr[63:DramAddrWidth] == '0) &&
                  (image_end <= (DramAddrWidth + 1)'(1) << DramAddrWidth);
    end
  end

  assign hdr_we_o    = live && is_hdr;
  assign hdr_o       = beat_hdr;
  assign prog_we_o   = live && record_stored;
  assign prog_addr_o = LayerWidth'(record_idx);
  assign prog_data_o = cgn_layer_t'(beat_q);
  assign qual_we_o   = live && is_qual;
  assign qual_addr_o = 3'(beat_idx_q - beat_idx_t'(FirstQualBeat));
  assign qual_data_o = beat_q;

  // ---------------------------------------------------------------------------
  // CRC and program checks
  // ---------------------------------------------------------------------------
  // The program CRC and the record checks run while a LOAD streams the image
  // in, and their summary is kept with the slot. A LOADING slot is written by
  // nothing else, so VERIFY gets the same answer without reading the program
  // RAM back, and spends its time on the weight image only.
  logic               crc_busy;
  logic        [31:0] crc;
  logic               check_busy;
  logic               check_ok;
  sample_cnt_t        max_samples;

  cgn_mtab_crc u_crc (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .init_i    (start_i),
    .in_valid_i(crc_feed),
    .in_data_i (beat_q),
    .busy_o    (crc_busy),
    .crc_o     (crc)
  );

  cgn_mtab_check #(
    .Cfg(Cfg)
  ) u_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (start_i),
    .hdr_valid_i   (live && is_hdr),
    .weight_bytes_i(beat_hdr.weight_bytes),
    .rec_valid_i   (live && record_used),
    .rec_i         (cgn_layer_t'(beat_q)),
    .rec_first_i   (record_idx == '0),
    .rec_last_i    (8'(record_idx) == layers_q - 8'd1),
    .busy_o        (check_busy),
    .ok_o          (check_ok),
    .max_samples_o (max_samples)
  );

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  logic                    reads_done;
  logic                    finish;
  logic                    done_q;
  cgn_load_result_e        result_q;
  cgn_load_result_e        result_d;
  logic             [31:0] hdr_prog_crc_q;

  assign reads_done = (outstanding_q == '0) && (abort_i || req_left_q == '0);
  assign finish     = (state_q == EngFlush) && (flush_q == '0);

  always_comb begin
    if (aborted_q || abort_i) begin
      result_d = LoadResultAborted;
    end else if (bus_err_q) begin
      result_d = LoadResultBus;
    end else if (!verify_q) begin
      result_d = LoadResultOk;
    end else if (!prog_ok_q) begin
      result_d = LoadResultProgram;
    end else if (!prog_crc_ok_q || crc != weight_crc_q) begin
      result_d = LoadResultCrc;
    end else begin
      result_d = LoadResultOk;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= EngIdle;
      verify_q  <= 1'b0;
      bus_err_q <= 1'b0;
      aborted_q <= 1'b0;
      flush_q   <= '0;
      done_q    <= 1'b0;
      result_q  <= LoadResultNone;
    end else begin
      done_q <= 1'b0;
      if (beat_valid_q && beat_err_q) begin
        bus_err_q <= 1'b1;
      end
      if (abort_i && state_q != EngIdle) begin
        aborted_q <= 1'b1;
      end

      unique case (state_q)
        EngIdle: begin
          if (start_i) begin
            state_q   <= EngRun;
            verify_q  <= start_verify_i;
            bus_err_q <= 1'b0;
            aborted_q <= 1'b0;
          end
        end
        EngRun: begin
          if (reads_done) begin
            state_q <= EngFlush;
            flush_q <= 4'(FlushCycles);
          end
        end
        EngFlush: begin
          if (flush_q != '0) begin
            flush_q <= flush_q - 1'b1;
          end else begin
            state_q  <= EngIdle;
            done_q   <= 1'b1;
            result_q <= result_d;
          end
        end
        default: begin
          state_q <= EngIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      weight_crc_q  <= weight_crc_i;
      prog_ok_q     <= prog_ok_i;
      prog_crc_ok_q <= prog_crc_ok_i;
    end
    if (live && is_hdr) begin
      hdr_prog_crc_q <= beat_hdr.prog_crc;
    end
  end

  assign done_o                = done_q;
  assign result_o              = result_q;
  assign summary_we_o          = finish && !verify_q && !aborted_q && !abort_i;
  assign summary_prog_ok_o     = hdr_ok_q && check_ok;
  assign summary_crc_ok_o      = (crc == hdr_prog_crc_q);
  assign summary_max_samples_o = max_samples;
  assign wr_req_o              = hdr_we_o || prog_we_o || qual_we_o || summary_we_o;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_req_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_req_valid_o |-> load_req_ready_i);
  a_req_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_req_valid_o |-> load_req_o.beats <= BeatsWidth'(BurstBeats));
  a_req_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_req_valid_o |-> 32'(load_req_o.addr[11:5]) + 32'(load_req_o.beats) <= PageBeats);
  a_req_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_req_valid_o |-> load_req_o.beats != '0);
  a_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q <= 3'(MaxOutstanding));
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_rsp_valid_i |-> outstanding_q != '0);
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == EngIdle);
  a_flush_covers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish |-> !crc_busy && !check_busy);
`endif

endmodule
