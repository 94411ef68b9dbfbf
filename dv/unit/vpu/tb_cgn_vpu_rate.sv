// =============================================================================
// tb_cgn_vpu_rate.sv
// Post-processing rate over short back-to-back commands
// =============================================================================

module tb_cgn_vpu_rate
  import cgn_pkg::*;
#(
  parameter cgn_cfg_t Cfg = CgnDefaultCfg
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic done_o,
  output int   passed_o,
  output int   failed_o
);

  localparam int unsigned Dim = Cfg.ArrayDim;
  localparam int unsigned Groups = 256 / Dim;
  localparam int unsigned BlockBeats = ParamBlockBytes / BeatBytes;
  localparam int Posts = 64;
  localparam int Runs = 4;

  // Each run alternates the buffer and steps the group with every command
  int counts[Runs] = '{1, 2, 4, 16};

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                       post_valid;
  cgn_post_cmd_t                              post;
  logic                                       post_ready;
  logic                                       post_done;
  logic                                       param_valid;
  cgn_param_cmd_t                             param;
  logic                                       param_ready;
  logic                                       param_done;
  // verilator lint_off UNUSEDSIGNAL
  // Depthwise, residual and logit outputs stay quiet in these runs
  logic                                       dw_ready;
  logic                                       dw_done;
  // verilator lint_on UNUSEDSIGNAL
  logic                                       idle;
  logic                                       sum_valid;
  logic                                       sum_ready;
  logic                                       prm_valid;
  cgn_dma_rdata_t                             prm;
  logic                                       prm_ready;
  logic                                       pw_valid;
  spad_addr_t                                 pw_addr;
  logic           [             Dim*8-1:0]    pw_data;
  // verilator lint_off UNUSEDSIGNAL
  logic                                       rr_valid;
  spad_addr_t                                 rr_addr;
  logic                                       dw_req_valid;
  spad_addr_t                                 dw_req_addr;
  logic                                       dw_wr_valid;
  spad_addr_t                                 dw_wr_addr;
  logic           [             Dim*8-1:0]    dw_wr_wdata;
  logic                                       logit_valid;
  logic           [         LaneWidth-1:0]    logit_lane;
  logic                                       logit_bank;
  logic           [        FrameWidth-2:0]    logit_frame;
  logic           [NumClasses*LogitWidth-1:0] logit_data;
  // verilator lint_on UNUSEDSIGNAL

  cgn_vpu #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .post_valid_i   (post_valid),
    .post_i         (post),
    .post_ready_o   (post_ready),
    .post_done_o    (post_done),
    .param_valid_i  (param_valid),
    .param_i        (param),
    .param_ready_o  (param_ready),
    .param_done_o   (param_done),
    .dw_valid_i     (1'b0),
    .dw_i           ('0),
    .dw_ready_o     (dw_ready),
    .dw_done_o      (dw_done),
    .idle_o         (idle),
    .sum_valid_i    (sum_valid),
    .sum_i          ('0),
    .sum_ready_o    (sum_ready),
    .prm_rsp_valid_i(prm_valid),
    .prm_rsp_i      (prm),
    .prm_rsp_ready_o(prm_ready),
    .pw_req_valid_o (pw_valid),
    .pw_req_ready_i (1'b1),
    .pw_req_addr_o  (pw_addr),
    .pw_req_wdata_o (pw_data),
    .rr_req_valid_o (rr_valid),
    .rr_req_ready_i (1'b1),
    .rr_req_addr_o  (rr_addr),
    .rr_rsp_valid_i (1'b0),
    .rr_rsp_rdata_i ('0),
    .dw_req_valid_o (dw_req_valid),
    .dw_req_ready_i (1'b1),
    .dw_req_addr_o  (dw_req_addr),
    .dw_rsp_valid_i (1'b0),
    .dw_rsp_rdata_i ('0),
    .dw_wr_valid_o  (dw_wr_valid),
    .dw_wr_ready_i  (1'b1),
    .dw_wr_addr_o   (dw_wr_addr),
    .dw_wr_wdata_o  (dw_wr_wdata),
    .logit_valid_o  (logit_valid),
    .logit_lane_o   (logit_lane),
    .logit_bank_o   (logit_bank),
    .logit_frame_o  (logit_frame),
    .logit_data_o   (logit_data)
  );

  // ---------------------------------------------------------------------------
  // Expected output
  // ---------------------------------------------------------------------------
  // A zero sum gives rhaz(bias x mult, shift), saturated, on every step, so
  // each lane's byte follows from the record of its channel alone
  `include "tb_cgn_requant_ref.svh"

  logic [7:0] lane_byte[2][256];

  function automatic logic [63:0] record_of(int pbuf, int channel);
    int bias;
    int mult;
    int shift;
    bias  = int'($urandom_range(600)) - 300 + ((pbuf == 0) ? 0 : 1000) * channel;
    mult  = $urandom_range(65535, 1);
    shift = $urandom_range(20, 8);
    lane_byte[pbuf][channel] = 8'(clamp(rhaz(longint'(bias) * longint'(mult), shift), -128, 127));
    return {8'h00, 8'(shift), 16'(mult), 32'(bias)};
  endfunction

  logic [255:0] beats[2][BlockBeats];

  initial begin
    for (int pbuf = 0; pbuf < 2; pbuf++) begin
      for (int beat = 0; beat < BlockBeats; beat++) begin
        beats[pbuf][beat] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                             $urandom};
      end
      for (int channel = 0; channel < 256; channel++) begin
        beats[pbuf][channel/4][64*(channel%4)+:64] = record_of(pbuf, channel);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  /* verilator lint_off BLKSEQ */
  typedef enum int {
    Load,
    Run,
    Drain,
    Finish
  } phase_e;

  phase_e phase;
  int     loads_sent;
  int     loads_done;
  int     beat;
  int     run;
  int     sent;
  int     landed;
  int     sums_left;
  longint cycle;
  longint first_sum;
  bit     started;
  int     wrong;

  function automatic cgn_post_cmd_t make_post(int index, logic [9:0] count);
    cgn_post_cmd_t cmd;
    cmd           = '0;
    cmd.count     = count;
    cmd.t0        = SampleWidth'(0);
    cmd.group     = 4'((index / 2) % Groups);
    cmd.out_base  = spad_addr_t'(index * Dim * 16 * Groups);
    cmd.cout      = 9'(256);
    cmd.act       = ActNone;
    cmd.layer_end = (index == Posts - 1);
    cmd.pbuf      = index[0];
    return cmd;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase       <= Load;
      post_valid  <= 1'b0;
      post        <= '0;
      param_valid <= 1'b0;
      param       <= '0;
      prm_valid   <= 1'b0;
      prm         <= '0;
      sum_valid   <= 1'b0;
      done_o      <= 1'b0;
      loads_sent = 0;
      loads_done = 0;
      beat       = 0;
      run        = 0;
      sent       = 0;
      landed     = 0;
      sums_left  = 0;
      cycle      = 0;
      first_sum  = 0;
      started    = 1'b0;
      passed_o   <= 0;
      failed_o   <= 0;
    end else begin
      cycle++;
      if (param_done) begin
        loads_done++;
      end

      // Parameter loads of both buffers, beats without gaps
      if (param_valid && param_ready) begin
        loads_sent++;
      end
      param_valid <= (phase == Load) && (loads_sent < 2);
      param.pbuf  <= 1'(loads_sent);
      if (!prm_valid || prm_ready) begin
        if (beat < 2 * BlockBeats) begin
          prm_valid <= 1'b1;
          prm.data  <= beats[beat/BlockBeats][beat%BlockBeats];
          prm.last  <= ((beat % BlockBeats) == BlockBeats - 1);
          beat++;
        end else begin
          prm_valid <= 1'b0;
        end
      end

      case (phase)
        Load: begin
          if (loads_done == 2) begin
            phase <= Run;
            sent = 0;
            landed = 0;
            started = 1'b0;
            sums_left = Posts * counts[run];
          end
        end
        Run: begin
          // Commands and sums are offered in every cycle
          if (post_valid && post_ready) begin
            sent++;
          end
          if (!post_valid || post_ready) begin
            post_valid <= (sent < Posts);
            post       <= make_post(sent, 10'(counts[run]));
          end
          if (sum_valid && sum_ready) begin
            if (!started) begin
              first_sum = cycle;
              started   = 1'b1;
            end
            sums_left--;
          end
          sum_valid <= (sums_left > 0);
          if (post_done) begin
            landed++;
            if (landed == Posts) begin
              $display("RATE A=%0d post-processing, %0d commands of %0d steps: %0d cycles, %0.2f per command",
                       Dim, Posts, counts[run], cycle - first_sum,
                       real'(cycle - first_sum) / real'(Posts));
              phase <= Drain;
            end
          end
        end
        Drain: begin
          if (idle) begin
            if (run == Runs - 1) begin
              phase <= Finish;
            end else begin
              run++;
              phase <= Load;
            end
          end
        end
        default: begin
          done_o <= 1'b1;
        end
      endcase

      // Output bytes follow the records of the command's buffer and group
      if (pw_valid) begin
        automatic int index = int'(pw_addr) / (16 * Groups);
        automatic int group = (index / 2) % Groups;
        for (int lane = 0; lane < Dim; lane++) begin
          if (pw_data[8*lane+:8] !== lane_byte[index%2][group*Dim+lane]) begin
            wrong++;
          end
        end
        if (wrong == 0) begin
          passed_o <= passed_o + 1;
        end else begin
          failed_o <= failed_o + 1;
          if (failed_o < 5) begin
            $display("[A=%0d] rate run %0d: word %0d of command %0d has %0d wrong lanes", Dim, run,
                     pw_addr, index, wrong);
          end
        end
        wrong = 0;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
