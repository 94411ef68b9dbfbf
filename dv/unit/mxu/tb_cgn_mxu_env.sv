// =============================================================================
// tb_cgn_mxu_env.sv
// Stimulus, reference and checker for one array size
// =============================================================================

module tb_cgn_mxu_env
  import cgn_pkg::*;
#(
  parameter cgn_cfg_t    Cfg       = CgnDefaultCfg,
  parameter int unsigned NumGroups = 40
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic done_o,
  output int   passed_o,
  output int   failed_o
);

  localparam int unsigned Dim = Cfg.ArrayDim;
  localparam int unsigned VecWidth = Dim * 8;
  localparam int unsigned SumWidth = Dim * 32;
  localparam int unsigned MaxRandom = 600;
  localparam int unsigned MaxLong = 1023;
  localparam int unsigned OutDepth = 2 * Dim + 16;

  typedef logic [VecWidth-1:0] vec_t;
  typedef logic [SumWidth-1:0] sum_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic          pass_valid;
  cgn_pass_cmd_t pass;
  logic          pass_ready;
  logic          vec_valid;
  vec_t          vec;
  logic          vec_ready;
  logic          tile_valid;
  vec_t          tile_row;
  logic          tile_ready;
  logic          sum_valid;
  sum_t          sum;
  logic          sum_ready;
  logic          busy;
  logic          idle;

  cgn_mxu #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .pass_valid_i    (pass_valid),
    .pass_i          (pass),
    .pass_ready_o    (pass_ready),
    .vec_valid_i     (vec_valid),
    .vec_i           (vec),
    .vec_ready_o     (vec_ready),
    .tile_row_valid_i(tile_valid),
    .tile_row_i      (tile_row),
    .tile_row_ready_o(tile_ready),
    .sum_valid_o     (sum_valid),
    .sum_o           (sum),
    .sum_ready_i     (sum_ready),
    .busy_o          (busy),
    .idle_o          (idle)
  );

  // ---------------------------------------------------------------------------
  // Scenario and reference
  // ---------------------------------------------------------------------------
  cgn_pass_cmd_t pass_list   [$];
  vec_t          tile_rows   [$];
  vec_t          vectors     [$];
  bit            pass_ends   [$];
  bit            wait_banks  [$];
  sum_t          expected    [$];
  int            busy_cycles;
  int            admitted;
  longint        first_admit;
  longint        last_directed;

  function automatic logic [7:0] pick_byte(int mode);
    case (mode)
      1:       return 8'h80;
      2:       return 8'h7f;
      3:       return ($urandom_range(1) != 0) ? 8'h80 : 8'h7f;
      default: return 8'($urandom);
    endcase
  endfunction

  function automatic int pick_length(bit multi);
    int unsigned kind = $urandom_range(99);
    if (kind < 20) begin
      return $urandom_range(2, 1);
    end else if (kind < 45) begin
      return $urandom_range(8, 1);
    end else if (kind < 70) begin
      return $urandom_range(2 * Dim + 8, 9);
    end else if (multi) begin
      return $urandom_range(Cfg.AccDepth, 2 * Dim + 9);
    end
    return $urandom_range(MaxRandom, 2 * Dim + 9);
  endfunction

  // Fixed arrays keep the reference loops fast
  int         acc   [MaxLong] [Dim];
  logic [7:0] weight[    Dim] [Dim];
  logic [7:0] x     [    Dim];

  // The first groups run without stalls to check that passes follow each
  // other with no bubble once the loads keep up.
  localparam int unsigned DirectedGroups = 4;
  localparam int unsigned DirectedLength = 2 * Dim + 16;

  // Two groups of two passes of 1 and 2 steps follow, also without stalls.
  // Their first vector waits until both tiles are loaded, so the second pass
  // reads each accumulator row one or two cycles after the first wrote it.
  localparam int unsigned ShortGroups = 2;

  // Then a group of two AccDepth passes at the extreme operands, whose last
  // pass runs with the sums held off until the array stops taking vectors
  localparam int unsigned HoldGroup = DirectedGroups + ShortGroups;

  int directed_vectors;
  int calm_vectors;
  int hold_first;
  int hold_end;
  int hold_sum_first;

  // Groups and length of zero, and a mode of -1, are drawn at random
  task automatic build_group(int fixed_groups, int fixed_length, int fixed_mode, bit wait_tiles);
    int            row_groups;
    int            length;
    int            mode;
    vec_t          word;
    sum_t          result;
    cgn_pass_cmd_t cmd;

    row_groups = ($urandom_range(3) == 0) ? 1 : $urandom_range(5, 2);
    length     = pick_length(row_groups > 1);
    mode       = ($urandom_range(9) == 0) ? $urandom_range(3, 1) : 0;
    if (fixed_groups > 0) row_groups = fixed_groups;
    if (fixed_length > 0) length = fixed_length;
    if (fixed_mode >= 0) mode = fixed_mode;

    for (int i = 0; i < length; i++) begin
      for (int c = 0; c < Dim; c++) begin
        acc[i][c] = 0;
      end
    end

    for (int rg = 0; rg < row_groups; rg++) begin
      cmd       = '0;
      cmd.count = 10'(length);
      cmd.first = (rg == 0);
      cmd.last  = (rg == row_groups - 1);
      cmd.ctx   = 4'($urandom);
      pass_list.push_back(cmd);

      for (int r = 0; r < Dim; r++) begin
        for (int c = 0; c < Dim; c++) begin
          weight[r][c] = pick_byte(mode);
          word[8*c+:8] = weight[r][c];
        end
        tile_rows.push_back(word);
      end

      for (int i = 0; i < length; i++) begin
        for (int r = 0; r < Dim; r++) begin
          x[r]         = pick_byte(mode);
          word[8*r+:8] = x[r];
        end
        vectors.push_back(word);
        pass_ends.push_back(i == length - 1);
        wait_banks.push_back(wait_tiles && (rg == 0) && (i == 0));
        for (int c = 0; c < Dim; c++) begin
          for (int r = 0; r < Dim; r++) begin
            acc[i][c] += $signed(x[r]) * $signed(weight[r][c]);
          end
        end
      end
    end

    for (int i = 0; i < length; i++) begin
      for (int c = 0; c < Dim; c++) begin
        result[32*c+:32] = acc[i][c];
      end
      expected.push_back(result);
    end
  endtask

  // Testbench processes update their own counters at once
  /* verilator lint_off BLKSEQ */

  // ---------------------------------------------------------------------------
  // Drivers with random stalls
  // ---------------------------------------------------------------------------
  int unsigned stall_pass;
  int unsigned stall_vec;
  int unsigned stall_tile;
  int unsigned stall_sum;
  bit          burst_vec;
  int          gap_vec;
  bit          gap_next;
  int          next_pass;
  int          next_vec;
  int          next_row;
  int          next_sum;
  longint      cycle;
  bit          built;

  // Hold of the sums over the last pass of the hold group
  typedef enum int {
    HoldBefore,
    HoldOn,
    HoldReleased
  } hold_e;

  hold_e hold_state;
  int    hold_expect;
  int    hold_refused;
  int    hold_passed;
  int    hold_failed;

  function automatic int unsigned pick_stall();
    int unsigned kind = $urandom_range(4);
    case (kind)
      0:       return 0;
      1:       return 20;
      2:       return 50;
      3:       return 80;
      default: return 95;
    endcase
  endfunction

  initial begin
    built            = 1'b0;
    directed_vectors = DirectedGroups * 2 * DirectedLength;
    for (int g = 0; g < NumGroups; g++) begin
      if (g < DirectedGroups) begin
        build_group(2, DirectedLength, 0, 1'b0);
      end else if (g < HoldGroup) begin
        build_group(2, g - DirectedGroups + 1, 0, 1'b1);
      end else if (g == HoldGroup) begin
        hold_first     = vectors.size() + Cfg.AccDepth;
        hold_sum_first = expected.size();
        build_group(2, Cfg.AccDepth, 3, 1'b0);
        hold_end     = vectors.size();
        calm_vectors = vectors.size();
      end else if (g == NumGroups - 1) begin
        // longest pass the count field allows, first and last at once
        build_group(1, MaxLong, 0, 1'b0);
      end else begin
        build_group(0, 0, -1, 1'b0);
      end
    end
    built = 1'b1;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_valid <= 1'b0;
      vec_valid  <= 1'b0;
      tile_valid <= 1'b0;
      sum_ready  <= 1'b0;
      pass       <= '0;
      vec        <= '0;
      tile_row   <= '0;
      next_pass   = 0;
      next_vec    = 0;
      next_row    = 0;
      cycle       = 0;
      busy_cycles = 0;
      admitted    = 0;
      stall_pass  = 0;
      stall_vec   = 0;
      stall_tile  = 0;
      stall_sum   = 0;
      burst_vec   = 1'b0;
      gap_vec     = 0;
      gap_next    = 1'b0;
      hold_state  = HoldBefore;
      hold_passed <= 0;
      hold_failed <= 0;
    end else if (built) begin
      cycle++;
      if (admitted < calm_vectors) begin
        stall_pass = 0;
        stall_vec  = 0;
        stall_tile = 0;
        stall_sum  = 0;
        burst_vec  = 1'b0;
      end else if (cycle % 1500 == 1) begin
        stall_pass = pick_stall();
        stall_vec  = pick_stall();
        stall_tile = pick_stall();
        stall_sum  = pick_stall();
        burst_vec  = ($urandom_range(2) == 0);
      end
      if (busy) begin
        busy_cycles++;
      end
      if (vec_valid && vec_ready) begin
        if (admitted == 0) begin
          first_admit = cycle;
        end
        if (admitted == directed_vectors - 1) begin
          last_directed = cycle;
        end
        admitted++;
      end

      // The hold starts with the first vector of the held pass, when every
      // earlier sum should have left. Each sum still inside then takes one of
      // the OutDepth places.
      if ((hold_state == HoldBefore) && (admitted > hold_first)) begin
        hold_state   = HoldOn;
        hold_expect  = int'(OutDepth) - (hold_sum_first - next_sum);
        hold_refused = 0;
      end
      if (hold_state == HoldOn) begin
        hold_refused = (vec_valid && !vec_ready) ? hold_refused + 1 : 0;
        if ((hold_refused >= 4 * int'(Dim)) || (admitted >= hold_end)) begin
          hold_state = HoldReleased;
          $display("[A=%0d] sums held off: %0d vectors of the pass taken, expected %0d", Dim,
                   admitted - hold_first, hold_expect);
          if ((admitted - hold_first == hold_expect) && sum_valid) begin
            hold_passed <= 1;
          end else begin
            hold_failed <= 1;
          end
        end
      end

      if (!pass_valid || pass_ready) begin
        if ((next_pass < pass_list.size()) && ($urandom_range(99) >= stall_pass)) begin
          pass_valid <= 1'b1;
          pass       <= pass_list[next_pass];
          next_pass++;
        end else begin
          pass_valid <= 1'b0;
        end
      end

      // Burst mode holds the vectors back long enough for the next tile to
      // load, then sends them back to back across short passes.
      if (!vec_valid || vec_ready) begin
        if (gap_vec > 0) begin
          gap_vec--;
          vec_valid <= 1'b0;
        end else if (next_vec < vectors.size() && wait_banks[next_vec]
                     && (vec_valid || (u_dut.bank_full_q != 2'b11))) begin
          vec_valid <= 1'b0;
        end else if ((next_vec < vectors.size()) && (burst_vec || ($urandom_range(
            99
          ) >= stall_vec))) begin
          vec_valid <= 1'b1;
          vec       <= vectors[next_vec];
          if (burst_vec && pass_ends[next_vec]) begin
            gap_next = !gap_next;
            if (gap_next) begin
              gap_vec = $urandom_range(4 * Dim + 8, 2 * Dim);
            end
          end
          next_vec++;
        end else begin
          vec_valid <= 1'b0;
        end
      end

      if (!tile_valid || tile_ready) begin
        if ((next_row < tile_rows.size()) && ($urandom_range(99) >= stall_tile)) begin
          tile_valid <= 1'b1;
          tile_row   <= tile_rows[next_row];
          next_row++;
        end else begin
          tile_valid <= 1'b0;
        end
      end

      sum_ready <= (hold_state != HoldOn) && ($urandom_range(99) >= stall_sum);
    end
  end

  // Accumulator forwarding, counted to show the short-pass cases occur
  int fwd_write_hits;
  int fwd_old_hits;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_write_hits <= 0;
      fwd_old_hits   <= 0;
    end else if (u_dut.g_group[0].u_acc.read_tag_q.valid && !u_dut.g_group[0].u_acc.read_tag_q.first) begin
      fwd_write_hits <= fwd_write_hits + int'(u_dut.g_group[0].u_acc.fwd_write);
      fwd_old_hits   <= fwd_old_hits + int'(u_dut.g_group[0].u_acc.fwd_old);
    end
  end

  // ---------------------------------------------------------------------------
  // Checker
  // ---------------------------------------------------------------------------
  int sum_passed;
  int sum_failed;
  int rate_passed;
  int rate_failed;
  int forward_passed;
  int forward_failed;

  int hold_missed;

  assign passed_o = sum_passed + rate_passed + forward_passed + hold_passed;
  assign failed_o = sum_failed + rate_failed + forward_failed + hold_failed + hold_missed;

  // ---------------------------------------------------------------------------
  // Sum check
  // ---------------------------------------------------------------------------
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_sum = 0;
      sum_passed <= 0;
      sum_failed <= 0;
    end else if (sum_valid && sum_ready) begin
      if (next_sum >= expected.size()) begin
        $display("[A=%0d] unexpected sum vector %0d", Dim, next_sum);
        sum_failed <= sum_failed + 1;
      end else if (sum !== expected[next_sum]) begin
        sum_failed <= sum_failed + 1;
        if (sum_failed < 5) begin
          for (int c = 0; c < Dim; c++) begin
            if (sum[32*c+:32] !== expected[next_sum][32*c+:32]) begin
              $display("[A=%0d] vector %0d lane %0d: got %0d expected %0d", Dim, next_sum, c,
                       $signed(sum[32*c+:32]), $signed(expected[next_sum][32*c+:32]));
              break;
            end
          end
        end
      end else begin
        sum_passed <= sum_passed + 1;
      end
      next_sum++;
    end
  end

  // Done once every expected vector is out and the unit reports idle
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o         <= 1'b0;
      rate_passed    <= 0;
      rate_failed    <= 0;
      forward_passed <= 0;
      forward_failed <= 0;
      hold_missed    <= 0;
    end else if (built && !done_o && (next_sum == expected.size()) && idle
                 && (next_vec == vectors.size()) && !vec_valid) begin
      done_o <= 1'b1;
      $display("[A=%0d] %0d passes, %0d vectors, %0d sums, %0d busy cycles of %0d", Dim,
               pass_list.size(), vectors.size(), expected.size(), busy_cycles, cycle);
      if (last_directed - first_admit + 1 != longint'(directed_vectors)) begin
        $display("[A=%0d] back-to-back passes took %0d cycles for %0d vectors", Dim,
                 last_directed - first_admit + 1, directed_vectors);
        rate_failed <= 1;
      end else begin
        rate_passed <= 1;
      end
      $display("[A=%0d] accumulator forwards: %0d from add stage, %0d from write stage", Dim,
               fwd_write_hits, fwd_old_hits);
      if ((fwd_write_hits == 0) || (fwd_old_hits == 0)) begin
        $display("[A=%0d] no accumulator row was read one and two cycles after its write", Dim);
        forward_failed <= 1;
      end else begin
        forward_passed <= 1;
      end
      if (hold_state != HoldReleased) begin
        $display("[A=%0d] the sums were never held off over a whole pass", Dim);
        hold_missed <= 1;
      end
      if (busy_cycles != admitted) begin
        $display("[A=%0d] busy count %0d differs from admissions %0d", Dim, busy_cycles, admitted);
      end
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule
