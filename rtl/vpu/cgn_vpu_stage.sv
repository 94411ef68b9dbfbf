// =============================================================================
// cgn_vpu_stage.sv
// Parameter RAM banks and the register a group is staged in
// =============================================================================

module cgn_vpu_stage #(
  parameter int unsigned Width  = 216,
  parameter int unsigned Beats  = 16,
  parameter int unsigned Groups = 4,
  parameter int unsigned Banks  = 2,
  parameter bit          Direct = 1'b0
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            wr_en_i,
  input  logic                            wr_pbuf_i,
  input  logic [$clog2(Groups*Beats)-1:0] wr_beat_i,
  input  logic [               Width-1:0] wr_data_i,
  input  logic                            fill_i,
  input  logic                            fill_pbuf_i,
  input  logic [      $clog2(Groups)-1:0] fill_group_i,
  output logic                            ready_o,
  output logic [         Beats*Width-1:0] data_o
);

  localparam int unsigned Rounds = Beats / Banks;
  localparam int unsigned Depth = 2 * Groups * Rounds;
  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned BankWidth = $clog2(Banks);
  localparam int unsigned BeatWidth = $clog2(Groups * Beats);
  localparam int unsigned RoundWidth = (Rounds > 1) ? $clog2(Rounds) : 1;
  localparam int unsigned GroupWidth = $clog2(Groups);

  // ---------------------------------------------------------------------------
  // Fill sequence, one round of Banks beats per cycle
  // ---------------------------------------------------------------------------
  logic                  filling_q;
  logic [RoundWidth-1:0] round_q;
  logic                  pbuf_q;
  logic [GroupWidth-1:0] group_q;
  logic                  load_q;
  logic [RoundWidth-1:0] slot_q;
  logic                  ready_q;
  logic                  read_en;
  logic                  read_pbuf;
  logic [GroupWidth-1:0] read_group;
  logic [RoundWidth-1:0] read_round;
  logic [ AddrWidth-1:0] read_addr;

  assign read_en    = fill_i || filling_q;
  assign read_pbuf  = fill_i ? fill_pbuf_i : pbuf_q;
  assign read_group = fill_i ? fill_group_i : group_q;
  assign read_round = fill_i ? '0 : round_q;

  if (Rounds > 1) begin : g_rounds
    assign read_addr = {read_pbuf, read_group, read_round};
  end else begin : g_one_round
    assign read_addr = {read_pbuf, read_group};
  end

  // A fill may restart at any time. Words of the old fill that still land are
  // overwritten by the new one before it reports ready.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filling_q <= 1'b0;
      round_q   <= '0;
      pbuf_q    <= 1'b0;
      group_q   <= '0;
      load_q    <= 1'b0;
      slot_q    <= '0;
      ready_q   <= 1'b0;
    end else begin
      load_q <= read_en;
      slot_q <= read_round;
      if (fill_i) begin
        filling_q <= (Rounds > 1);
        round_q   <= RoundWidth'(1);
        pbuf_q    <= fill_pbuf_i;
        group_q   <= fill_group_i;
        ready_q   <= 1'b0;
      end else begin
        if (filling_q) begin
          round_q <= round_q + 1'b1;
          if (round_q == RoundWidth'(Rounds - 1)) begin
            filling_q <= 1'b0;
          end
        end
        if (load_q && (slot_q == RoundWidth'(Rounds - 1))) begin
          ready_q <= 1'b1;
        end
      end
    end
  end

  assign ready_o = ready_q && !fill_i;

  // ---------------------------------------------------------------------------
  // Banks, beat j of a group in bank j mod Banks
  // ---------------------------------------------------------------------------
  logic [AddrWidth-1:0] write_addr;

  assign write_addr = AddrWidth'((BeatWidth + 1)'({wr_pbuf_i, wr_beat_i}) >> BankWidth);

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic             write;
    logic [Width-1:0] word;

    assign write = wr_en_i && (wr_beat_i[BankWidth-1:0] == BankWidth'(bank));

    cgn_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
    ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (read_en),
      .rd_addr_i(read_addr),
      .rd_data_o(word),
      .wr_en_i  (write),
      .wr_addr_i(write_addr),
      .wr_data_i(wr_data_i)
    );

    if (Direct) begin : g_direct
      // One read fetches the whole group, and the RAM read registers hold it
      // until the next fill
      assign data_o[Width*bank+:Width] = word;
    end else begin : g_staged
      for (genvar round = 0; round < Rounds; round++) begin : g_round
        logic [Width-1:0] staged_q;

        always_ff @(posedge clk_i) begin
          if (load_q && (slot_q == RoundWidth'(round))) begin
            staged_q <= word;
          end
        end

        assign data_o[Width*(round*Banks+bank)+:Width] = staged_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (Banks > 1 && (Beats % Banks) == 0 && (Banks & (Banks - 1)) == 0);
    assert ((Rounds & (Rounds - 1)) == 0);
    assert (!Direct || (Rounds == 1));
  end
`endif

endmodule
