// =============================================================================
// cgn_spad.sv
// Banked activation scratchpad with stream arbitration
// =============================================================================

module cgn_spad
  import cgn_pkg::*;
#(
  parameter cgn_cfg_t Cfg = CgnBuildCfg
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      win_cmd_valid_i,
  input  cgn_win_cmd_t              win_cmd_i,
  output logic                      win_cmd_ready_o,
  output logic                      win_vec_valid_o,
  output logic [Cfg.ArrayDim*8-1:0] win_vec_o,
  input  logic                      win_vec_ready_i,
  input  logic                      pw_req_valid_i,
  output logic                      pw_req_ready_o,
  input  spad_addr_t                pw_req_addr_i,
  input  logic [Cfg.ArrayDim*8-1:0] pw_req_wdata_i,
  input  logic                      rr_req_valid_i,
  output logic                      rr_req_ready_o,
  input  spad_addr_t                rr_req_addr_i,
  output logic                      rr_rsp_valid_o,
  output logic [Cfg.ArrayDim*8-1:0] rr_rsp_rdata_o,
  input  logic                      dw_req_valid_i,
  output logic                      dw_req_ready_o,
  input  spad_addr_t                dw_req_addr_i,
  output logic                      dw_rsp_valid_o,
  output logic [Cfg.ArrayDim*8-1:0] dw_rsp_rdata_o,
  input  logic                      dw_wr_valid_i,
  output logic                      dw_wr_ready_o,
  input  spad_addr_t                dw_wr_addr_i,
  input  logic [Cfg.ArrayDim*8-1:0] dw_wr_wdata_i,
  input  logic                      sg_req_valid_i,
  output logic                      sg_req_ready_o,
  input  logic                      sg_req_we_i,
  input  spad_addr_t                sg_req_addr_i,
  input  logic [Cfg.ArrayDim*8-1:0] sg_req_wdata_i,
  output logic                      sg_rsp_valid_o,
  output logic [Cfg.ArrayDim*8-1:0] sg_rsp_rdata_o,
  output logic                      wr_empty_o
);

  localparam int unsigned VecWidth      = Cfg.ArrayDim * 8;
  localparam int unsigned NumWords      = Cfg.SpadBytes / Cfg.ArrayDim;
  localparam int unsigned WordAddrWidth = $clog2(NumWords);
  localparam int unsigned NumBanks      = Cfg.SpadBanks;
  localparam int unsigned BankWidth     = $clog2(NumBanks);
  localparam int unsigned BankDepth     = NumWords / NumBanks;
  localparam int unsigned RowWidth      = $clog2(BankDepth);
  localparam int unsigned StreamDepth   = 2;
  localparam int unsigned CountWidth    = $clog2(StreamDepth + 1);
  localparam int unsigned NumShared     = 5;
  localparam int unsigned RankWidth     = $clog2(NumShared);
  localparam int unsigned StarveLimit   = 8;
  localparam int unsigned WaitBound     = StarveLimit + NumShared - 1;
  localparam int unsigned WaitWidth     = $clog2(WaitBound + 2);

  typedef logic [WordAddrWidth-1:0] word_addr_t;
  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [VecWidth-1:0] word_t;

  typedef struct packed {
    logic  we;
    bank_t bank;
    row_t  row;
    word_t wdata;
  } wr_entry_t;

  typedef struct packed {
    bank_t bank;
    row_t  row;
  } rd_entry_t;

  // Requesters, the window ports first and the readers last
  typedef enum int unsigned {
    ReqWinLo   = 0,
    ReqWinHi   = 1,
    ReqPw      = 2,
    ReqDwWrite = 3,
    ReqRr      = 4,
    ReqDwRead  = 5,
    ReqSg      = 6,
    NumReq     = 7
  } req_e;

  // ---------------------------------------------------------------------------
  // Bank mapping
  // ---------------------------------------------------------------------------
  // The low bits of the word index are XORed with every higher group of bank
  // bits. A stream whose stride is a multiple of the bank count then walks
  // through the banks instead of staying on one of them.
  function automatic bank_t bank_of(word_addr_t word);
    bank_t bank;
    bank = word[BankWidth-1:0];
    for (int bit_index = BankWidth; bit_index < WordAddrWidth; bit_index++) begin
      bank[(bit_index-BankWidth)%BankWidth] ^= word[bit_index];
    end
    return bank;
  endfunction

  function automatic row_t row_of(word_addr_t word);
    return row_t'(word >> BankWidth);
  endfunction

  // ---------------------------------------------------------------------------
  // Stream buffers
  // ---------------------------------------------------------------------------
  logic [NumReq-1:0] req_valid;
  logic [NumReq-1:0] req_gnt;
  logic [NumReq-1:0] req_we;
  bank_t             req_bank [NumReq];
  row_t              req_row [NumReq];
  word_t             req_wdata [NumReq];

  wr_entry_t pw_in;
  wr_entry_t dww_in;
  wr_entry_t sg_in;
  rd_entry_t rr_in;
  rd_entry_t dwr_in;
  wr_entry_t pw_head;
  wr_entry_t dww_head;
  wr_entry_t sg_head;
  rd_entry_t rr_head;
  rd_entry_t dwr_head;

  logic [CountWidth-1:0] pw_count;
  logic [CountWidth-1:0] dww_count;

  always_comb begin
    pw_in.we    = 1'b1;
    pw_in.bank  = bank_of(word_addr_t'(pw_req_addr_i));
    pw_in.row   = row_of(word_addr_t'(pw_req_addr_i));
    pw_in.wdata = pw_req_wdata_i;

    dww_in.we    = 1'b1;
    dww_in.bank  = bank_of(word_addr_t'(dw_wr_addr_i));
    dww_in.row   = row_of(word_addr_t'(dw_wr_addr_i));
    dww_in.wdata = dw_wr_wdata_i;

    sg_in.we    = sg_req_we_i;
    sg_in.bank  = bank_of(word_addr_t'(sg_req_addr_i));
    sg_in.row   = row_of(word_addr_t'(sg_req_addr_i));
    sg_in.wdata = sg_req_wdata_i;

    rr_in.bank  = bank_of(word_addr_t'(rr_req_addr_i));
    rr_in.row   = row_of(word_addr_t'(rr_req_addr_i));

    dwr_in.bank = bank_of(word_addr_t'(dw_req_addr_i));
    dwr_in.row  = row_of(word_addr_t'(dw_req_addr_i));
  end

  cgn_fifo #(
    .T     (wr_entry_t),
    .Depth (StreamDepth)
  ) u_pw_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (pw_req_valid_i),
    .in_ready_o  (pw_req_ready_o),
    .in_data_i   (pw_in),
    .out_valid_o (req_valid[ReqPw]),
    .out_ready_i (req_gnt[ReqPw]),
    .out_data_o  (pw_head),
    .count_o     (pw_count)
  );

  cgn_fifo #(
    .T     (rd_entry_t),
    .Depth (StreamDepth)
  ) u_rr_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (rr_req_valid_i),
    .in_ready_o  (rr_req_ready_o),
    .in_data_i   (rr_in),
    .out_valid_o (req_valid[ReqRr]),
    .out_ready_i (req_gnt[ReqRr]),
    .out_data_o  (rr_head),
    // Occupancy is not needed
    /* verilator lint_off PINCONNECTEMPTY */
    .count_o     ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  cgn_fifo #(
    .T     (wr_entry_t),
    .Depth (StreamDepth)
  ) u_dww_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (dw_wr_valid_i),
    .in_ready_o  (dw_wr_ready_o),
    .in_data_i   (dww_in),
    .out_valid_o (req_valid[ReqDwWrite]),
    .out_ready_i (req_gnt[ReqDwWrite]),
    .out_data_o  (dww_head),
    .count_o     (dww_count)
  );

  cgn_fifo #(
    .T     (rd_entry_t),
    .Depth (StreamDepth)
  ) u_dwr_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (dw_req_valid_i),
    .in_ready_o  (dw_req_ready_o),
    .in_data_i   (dwr_in),
    .out_valid_o (req_valid[ReqDwRead]),
    .out_ready_i (req_gnt[ReqDwRead]),
    .out_data_o  (dwr_head),
    // Occupancy is not needed
    /* verilator lint_off PINCONNECTEMPTY */
    .count_o     ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  cgn_fifo #(
    .T     (wr_entry_t),
    .Depth (StreamDepth)
  ) u_sg_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (sg_req_valid_i),
    .in_ready_o  (sg_req_ready_o),
    .in_data_i   (sg_in),
    .out_valid_o (req_valid[ReqSg]),
    .out_ready_i (req_gnt[ReqSg]),
    .out_data_o  (sg_head),
    // Occupancy is not needed
    /* verilator lint_off PINCONNECTEMPTY */
    .count_o     ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------
  // Window reader
  // ---------------------------------------------------------------------------
  logic [1:0]                    win_rd_valid;
  logic [1:0][WordAddrWidth-1:0] win_rd_addr;
  logic [1:0]                    win_rsp_valid;
  logic [1:0][VecWidth-1:0]      win_rsp_data;

  cgn_spad_win #(
    .Cfg           (Cfg),
    .WordAddrWidth (WordAddrWidth)
  ) u_win (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cmd_valid_i    (win_cmd_valid_i),
    .cmd_i          (win_cmd_i),
    .cmd_ready_o    (win_cmd_ready_o),
    .vec_valid_o    (win_vec_valid_o),
    .vec_o          (win_vec_o),
    .vec_ready_i    (win_vec_ready_i),
    .rd_valid_o     (win_rd_valid),
    .rd_addr_o      (win_rd_addr),
    .rd_gnt_i       (req_gnt[ReqWinHi:ReqWinLo]),
    .rd_rsp_valid_i (win_rsp_valid),
    .rd_rsp_data_i  (win_rsp_data)
  );

  // ---------------------------------------------------------------------------
  // Request heads
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      req_valid[port] = win_rd_valid[port];
      req_we[port]    = 1'b0;
      req_bank[port]  = bank_of(win_rd_addr[port]);
      req_row[port]   = row_of(win_rd_addr[port]);
      req_wdata[port] = '0;
    end

    req_we[ReqPw]    = pw_head.we;
    req_bank[ReqPw]  = pw_head.bank;
    req_row[ReqPw]   = pw_head.row;
    req_wdata[ReqPw] = pw_head.wdata;

    req_we[ReqRr]    = 1'b0;
    req_bank[ReqRr]  = rr_head.bank;
    req_row[ReqRr]   = rr_head.row;
    req_wdata[ReqRr] = '0;

    req_we[ReqDwWrite]    = dww_head.we;
    req_bank[ReqDwWrite]  = dww_head.bank;
    req_row[ReqDwWrite]   = dww_head.row;
    req_wdata[ReqDwWrite] = dww_head.wdata;

    req_we[ReqDwRead]    = 1'b0;
    req_bank[ReqDwRead]  = dwr_head.bank;
    req_row[ReqDwRead]   = dwr_head.row;
    req_wdata[ReqDwRead] = '0;

    req_we[ReqSg]    = sg_head.we;
    req_bank[ReqSg]  = sg_head.bank;
    req_row[ReqSg]   = sg_head.row;
    req_wdata[ReqSg] = sg_head.wdata;
  end

  // ---------------------------------------------------------------------------
  // Bank arbitration
  // ---------------------------------------------------------------------------
  // Every bank is given to the first valid requester in one order: shared
  // streams that have waited StarveLimit cycles, then the window ports, then
  // the other shared streams. Shared streams rank among themselves by urgency
  // and a priority that rotates every cycle. Both parts of that rank are
  // registered, so a grant is an AND of bank compares and flops.

  // Entry [other][shared] is set when stream other outranks stream shared
  typedef logic [NumShared-1:0][NumShared-1:0] beats_t;

  // Rank of a stream, its distance after the rotating head modulo NumShared
  function automatic logic [RankWidth:0] rank_of(logic [RankWidth-1:0] stream,
                                                 logic [RankWidth-1:0] rotate);
    logic [RankWidth:0] lifted;
    lifted = (RankWidth + 1)'(stream);
    if (stream < rotate) begin
      lifted = lifted + (RankWidth + 1)'(NumShared);
    end
    return lifted - (RankWidth + 1)'(rotate);
  endfunction

  function automatic beats_t rank_streams(logic [NumShared-1:0] urgent,
                                          logic [RankWidth-1:0] rotate);
    beats_t beats;
    for (int shared = 0; shared < NumShared; shared++) begin
      for (int other = 0; other < NumShared; other++) begin
        logic [RankWidth:0] rank_shared;
        logic [RankWidth:0] rank_other;
        rank_shared = rank_of(RankWidth'(shared), rotate);
        rank_other  = rank_of(RankWidth'(other), rotate);
        if (urgent[other] != urgent[shared]) begin
          beats[other][shared] = urgent[other];
        end else begin
          beats[other][shared] = (rank_other < rank_shared);
        end
      end
    end
    return beats;
  endfunction

  logic [NumReq-1:0]    same_bank [NumReq];
  logic [NumShared-1:0] urgent_q;
  logic [NumShared-1:0] urgent_d;
  beats_t               beats_q;
  beats_t               beats_d;
  logic [RankWidth-1:0] rotate_q;
  logic [RankWidth-1:0] rotate_d;
  logic [WaitWidth-1:0] wait_q   [NumShared];
  logic [WaitWidth-1:0] wait_d   [NumShared];

  always_comb begin
    for (int req = 0; req < NumReq; req++) begin
      for (int other = 0; other < NumReq; other++) begin
        same_bank[req][other] = (req_bank[req] == req_bank[other]);
      end
    end
  end

  always_comb begin
    // Window ports
    for (int port = ReqWinLo; port <= ReqWinHi; port++) begin
      req_gnt[port] = req_valid[port];
      for (int shared = 0; shared < NumShared; shared++) begin
        if (req_valid[ReqPw+shared] && urgent_q[shared] && same_bank[ReqPw+shared][port]) begin
          req_gnt[port] = 1'b0;
        end
      end
    end
    if (req_valid[ReqWinLo] && same_bank[ReqWinLo][ReqWinHi]) begin
      req_gnt[ReqWinHi] = 1'b0;
    end

    // Shared streams
    for (int shared = 0; shared < NumShared; shared++) begin
      req_gnt[ReqPw+shared] = req_valid[ReqPw+shared];
      for (int port = ReqWinLo; port <= ReqWinHi; port++) begin
        if (req_valid[port] && same_bank[port][ReqPw+shared] && !urgent_q[shared]) begin
          req_gnt[ReqPw+shared] = 1'b0;
        end
      end
      for (int other = 0; other < NumShared; other++) begin
        if ((other != shared) && req_valid[ReqPw+other] && same_bank[ReqPw+other][ReqPw+shared]
            && beats_q[other][shared]) begin
          req_gnt[ReqPw+shared] = 1'b0;
        end
      end
    end
  end

  // Wait counters and next ranks
  assign rotate_d = (rotate_q == RankWidth'(NumShared - 1)) ? '0 : rotate_q + 1'b1;

  always_comb begin
    for (int shared = 0; shared < NumShared; shared++) begin
      if (!req_valid[ReqPw+shared] || req_gnt[ReqPw+shared]) begin
        wait_d[shared] = '0;
      end else if (wait_q[shared] != '1) begin
        wait_d[shared] = wait_q[shared] + 1'b1;
      end else begin
        wait_d[shared] = wait_q[shared];
      end
      urgent_d[shared] = (wait_d[shared] >= WaitWidth'(StarveLimit));
    end
    beats_d = rank_streams(urgent_d, rotate_d);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotate_q <= '0;
      urgent_q <= '0;
      beats_q  <= rank_streams('0, '0);
      for (int shared = 0; shared < NumShared; shared++) begin
        wait_q[shared] <= '0;
      end
    end else begin
      rotate_q <= rotate_d;
      urgent_q <= urgent_d;
      beats_q  <= beats_d;
      for (int shared = 0; shared < NumShared; shared++) begin
        wait_q[shared] <= wait_d[shared];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  logic  bank_req [NumBanks];
  logic  bank_we [NumBanks];
  row_t  bank_row [NumBanks];
  word_t bank_wdata[NumBanks];
  word_t bank_rdata[NumBanks];

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      bank_req[bank]   = 1'b0;
      bank_we[bank]    = 1'b0;
      bank_row[bank]   = '0;
      bank_wdata[bank] = '0;
      for (int req = 0; req < NumReq; req++) begin
        if (req_gnt[req] && (req_bank[req] == bank_t'(bank))) begin
          bank_req[bank]   = 1'b1;
          bank_we[bank]    = req_we[req];
          bank_row[bank]   = req_row[req];
          bank_wdata[bank] = req_wdata[req];
        end
      end
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    cgn_ram_1p #(
      .Width (VecWidth),
      .Depth (BankDepth)
    ) u_ram (
      .clk_i   (clk_i),
      .req_i   (bank_req[bank]),
      .we_i    (bank_we[bank]),
      .addr_i  (bank_row[bank]),
      .wdata_i (bank_wdata[bank]),
      .rdata_o (bank_rdata[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Read responses
  // ---------------------------------------------------------------------------
  // Window words go straight into the reader's own queues, the other streams
  // get a registered response two cycles after the grant.
  logic [NumReq-1:0]     rd_issued_q;
  bank_t                 rd_bank_q [NumReq];
  logic [NumReq-1:ReqRr] rsp_valid_q;
  word_t                 rsp_data_q [ReqRr:NumReq-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_issued_q <= '0;
      rsp_valid_q <= '0;
    end else begin
      rd_issued_q <= req_gnt & ~req_we;
      rsp_valid_q <= rd_issued_q[NumReq-1:ReqRr];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int req = 0; req < NumReq; req++) begin
      rd_bank_q[req] <= req_bank[req];
    end
    for (int req = ReqRr; req < NumReq; req++) begin
      if (rd_issued_q[req]) begin
        rsp_data_q[req] <= bank_rdata[rd_bank_q[req]];
      end
    end
  end

  assign win_rsp_valid   = rd_issued_q[ReqWinHi:ReqWinLo];
  assign win_rsp_data[0] = bank_rdata[rd_bank_q[ReqWinLo]];
  assign win_rsp_data[1] = bank_rdata[rd_bank_q[ReqWinHi]];

  assign rr_rsp_valid_o = rsp_valid_q[ReqRr];
  assign rr_rsp_rdata_o = rsp_data_q[ReqRr];
  assign dw_rsp_valid_o = rsp_valid_q[ReqDwRead];
  assign dw_rsp_rdata_o = rsp_data_q[ReqDwRead];
  assign sg_rsp_valid_o = rsp_valid_q[ReqSg];
  assign sg_rsp_rdata_o = rsp_data_q[ReqSg];

  // ---------------------------------------------------------------------------
  // Pending writes
  // ---------------------------------------------------------------------------
  logic [CountWidth-1:0] sg_writes_q;
  logic                  sg_write_in;
  logic                  sg_write_out;

  assign sg_write_in  = sg_req_valid_i && sg_req_ready_o && sg_req_we_i;
  assign sg_write_out = req_gnt[ReqSg] && sg_head.we;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sg_writes_q <= '0;
    end else begin
      sg_writes_q <= sg_writes_q + CountWidth'(sg_write_in) - CountWidth'(sg_write_out);
    end
  end

  assign wr_empty_o = (pw_count == '0) && (dww_count == '0) && (sg_writes_q == '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (NumWords % NumBanks == 0)
    else $fatal(1, "cgn_spad needs a whole number of rows per bank");
    assert ((1 << BankWidth) == NumBanks)
    else $fatal(1, "cgn_spad bank count must be a power of two");
    assert (NumReq - ReqPw == NumShared)
    else $fatal(1, "cgn_spad shares its banks among %0d streams", NumShared);
    assert (StarveLimit >= NumShared - 1)
    else $fatal(1, "cgn_spad starvation limit is too short for its bound");
  end

  a_pw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pw_req_valid_i && !pw_req_ready_o |=> pw_req_valid_i && $stable(
      pw_req_addr_i
  ) && $stable(
      pw_req_wdata_i
  ));

  a_rr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rr_req_valid_i && !rr_req_ready_o |=> rr_req_valid_i && $stable(
      rr_req_addr_i
  ));

  a_dw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dw_req_valid_i && !dw_req_ready_o |=> dw_req_valid_i && $stable(
      dw_req_addr_i
  ));

  a_dww_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dw_wr_valid_i && !dw_wr_ready_o |=> dw_wr_valid_i && $stable(
      dw_wr_addr_i
  ) && $stable(
      dw_wr_wdata_i
  ));

  a_sg_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sg_req_valid_i && !sg_req_ready_o |=> sg_req_valid_i && $stable(
      sg_req_we_i
  ) && $stable(
      sg_req_addr_i
  ));

  a_pw_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pw_req_valid_i |-> pw_req_addr_i < SpadAddrWidth'(NumWords));

  a_rr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rr_req_valid_i |-> rr_req_addr_i < SpadAddrWidth'(NumWords));

  a_dw_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dw_req_valid_i |-> dw_req_addr_i < SpadAddrWidth'(NumWords));

  a_dww_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dw_wr_valid_i |-> dw_wr_addr_i < SpadAddrWidth'(NumWords));

  a_sg_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sg_req_valid_i |-> sg_req_addr_i < SpadAddrWidth'(NumWords));

  a_sg_writes_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sg_writes_q <= CountWidth'(StreamDepth));

  // The window reader is refused its low port only by a starved stream
  a_win_lo_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid[ReqWinLo] && !req_gnt[ReqWinLo] |-> |(urgent_q & req_valid[NumReq-1:ReqPw]));

  // The window reader waits for at most one grant of every shared stream
  logic [WaitWidth-1:0] win_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_wait_q <= '0;
    end else if (!(|win_rd_valid) || (|req_gnt[ReqWinHi:ReqWinLo])) begin
      win_wait_q <= '0;
    end else if (win_wait_q != '1) begin
      win_wait_q <= win_wait_q + 1'b1;
    end
  end

  a_win_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_wait_q <= WaitWidth'(NumShared));

  // A stream is granted before it has been refused WaitBound + 1 times
  for (genvar shared = 0; shared < NumShared; shared++) begin : g_wait_asserts
    a_wait_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q[shared] <= WaitWidth'(WaitBound));

    a_wait_served :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wait_q[shared] == WaitWidth'(WaitBound) |-> req_gnt[ReqPw+shared]);
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank_asserts
    logic [NumReq-1:0] bank_gnt;

    always_comb begin
      for (int req = 0; req < NumReq; req++) begin
        bank_gnt[req] = req_gnt[req] && (req_bank[req] == bank_t'(bank));
      end
    end

    a_one_grant :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bank_gnt));
  end
`endif

endmodule
