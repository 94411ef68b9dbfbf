// =============================================================================
// m25_formal.sv
// Equivalence harnesses of cgn_mtab and mutant M25
// =============================================================================

// The slot table is busy exactly while the engine runs or reports done, and
// both agree on whether the run is a VERIFY
`define M25_ENGINE_OK(MTAB)                                                           \
  (MTAB.u_engine.state_q != 2'd3 &&                                                   \
   (!MTAB.u_engine.done_q || MTAB.u_engine.state_q == 2'd0) &&                        \
   MTAB.u_slots.eng_busy_q == (MTAB.u_engine.state_q != 2'd0 || MTAB.u_engine.done_q) && \
   (!MTAB.u_slots.eng_busy_q || MTAB.u_engine.verify_q == MTAB.u_slots.eng_verify_q))

// One side of the miter, with the engine invariant assumed
`define M25_SIDE(NAME, MODULE)                                                        \
module NAME                                                                           \
  import cgn_pkg::*;                                                                  \
(                                                                                     \
  input  logic                               clk_i,                                   \
  input  logic                               rst_ni,                                  \
  input  logic                               slot_cmd_valid_i,                        \
  input  logic             [            2:0] slot_cmd_op_i,                           \
  input  logic             [            7:0] slot_cmd_slot_i,                         \
  input  dram_addr_t                         slot_cmd_addr_i,                         \
  input  logic                               acq_valid_i,                             \
  input  slot_id_t                           acq_slot_i,                              \
  input  logic                               rel_valid_i,                             \
  input  slot_id_t                           rel_slot_i,                              \
  input  logic                               load_req_ready_i,                        \
  input  logic                               load_rsp_valid_i,                        \
  input  cgn_dma_rdata_t                     load_rsp_i,                              \
  input  logic                               prog_req_valid_i,                        \
  input  slot_id_t                           prog_req_slot_i,                         \
  input  logic             [ LayerWidth-1:0] prog_req_layer_i,                        \
  input  logic             [            1:0] qual_req_valid_i,                        \
  input  slot_id_t         [            1:0] qual_req_slot_i,                         \
  input  logic             [1:0][       7:0] qual_req_index_i,                        \
  output logic                               slot_cmd_rsp_valid_o,                    \
  output cgn_cmd_result_e                    slot_cmd_rsp_o,                          \
  output cgn_load_result_e [            3:0] slot_load_result_o,                      \
  output logic             [3:0][CtxWidth:0] slot_refs_o,                             \
  output logic                               load_busy_o,                             \
  output logic                               evt_slot_done_o,                         \
  output logic                               evt_slot_empty_o,                        \
  output cgn_slot_info_t   [            3:0] slot_info_o,                             \
  output logic             [            3:0] slot_ok_o,                               \
  output logic                               load_req_valid_o,                        \
  output cgn_dma_req_t                       load_req_o,                              \
  output logic                               load_rsp_ready_o,                        \
  output logic                               prog_rsp_valid_o,                        \
  output cgn_layer_t                         prog_rsp_o,                              \
  output logic             [1:0][       7:0] qual_rsp_o                               \
);                                                                                    \
  cgn_load_result_e  load_result[4];                                                  \
  logic [CtxWidth:0] refs       [4];                                                  \
  cgn_slot_info_t    info       [4];                                                  \
  slot_id_t          qual_slot  [2];                                                  \
  logic [7:0]        qual_index [2];                                                  \
  logic [7:0]        qual_rsp   [2];                                                  \
                                                                                      \
  for (genvar s = 0; s < 4; s++) begin : g_slot                                       \
    assign slot_load_result_o[s] = load_result[s];                                    \
    assign slot_refs_o[s]        = refs[s];                                           \
    assign slot_info_o[s]        = info[s];                                           \
  end                                                                                 \
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane                              \
    assign qual_slot[lane]  = qual_req_slot_i[lane];                                  \
    assign qual_index[lane] = qual_req_index_i[lane];                                 \
    assign qual_rsp_o[lane] = qual_rsp[lane];                                         \
  end                                                                                 \
                                                                                      \
  MODULE #(                                                                           \
    .Cfg(CgnDefaultCfg)                                                               \
  ) u_mtab (                                                                          \
    .clk_i               (clk_i),                                                     \
    .rst_ni              (rst_ni),                                                    \
    .slot_cmd_valid_i    (slot_cmd_valid_i),                                          \
    .slot_cmd_op_i       (cgn_slot_cmd_e'(slot_cmd_op_i)),                            \
    .slot_cmd_slot_i     (slot_cmd_slot_i),                                           \
    .slot_cmd_addr_i     (slot_cmd_addr_i),                                           \
    .slot_cmd_rsp_valid_o(slot_cmd_rsp_valid_o),                                      \
    .slot_cmd_rsp_o      (slot_cmd_rsp_o),                                            \
    .slot_load_result_o  (load_result),                                               \
    .slot_refs_o         (refs),                                                      \
    .load_busy_o         (load_busy_o),                                               \
    .evt_slot_done_o     (evt_slot_done_o),                                           \
    .evt_slot_empty_o    (evt_slot_empty_o),                                          \
    .slot_info_o         (info),                                                      \
    .slot_ok_o           (slot_ok_o),                                                 \
    .acq_valid_i         (acq_valid_i),                                               \
    .acq_slot_i          (acq_slot_i),                                                \
    .rel_valid_i         (rel_valid_i),                                               \
    .rel_slot_i          (rel_slot_i),                                                \
    .load_req_valid_o    (load_req_valid_o),                                          \
    .load_req_o          (load_req_o),                                                \
    .load_req_ready_i    (load_req_ready_i),                                          \
    .load_rsp_valid_i    (load_rsp_valid_i),                                          \
    .load_rsp_i          (load_rsp_i),                                                \
    .load_rsp_ready_o    (load_rsp_ready_o),                                          \
    .prog_req_valid_i    (prog_req_valid_i),                                          \
    .prog_req_slot_i     (prog_req_slot_i),                                           \
    .prog_req_layer_i    (prog_req_layer_i),                                          \
    .prog_rsp_valid_o    (prog_rsp_valid_o),                                          \
    .prog_rsp_o          (prog_rsp_o),                                                \
    .qual_req_valid_i    (qual_req_valid_i),                                          \
    .qual_req_slot_i     (qual_slot),                                                 \
    .qual_req_index_i    (qual_index),                                                \
    .qual_rsp_o          (qual_rsp)                                                   \
  );                                                                                  \
                                                                                      \
  always_comb begin                                                                   \
    assume (`M25_ENGINE_OK(u_mtab));                                                  \
  end                                                                                 \
endmodule

`M25_SIDE(m25_gold, cgn_mtab)
`M25_SIDE(m25_gate, cgn_mtab_m25)

// =============================================================================
// Engine invariant of the original, proven from reset
// =============================================================================
module m25_invariant
  import cgn_pkg::*;
(
  input logic           clk_i,
  input logic           rst_ni,
  input logic           slot_cmd_valid_i,
  input logic [2:0]     slot_cmd_op_i,
  input logic [7:0]     slot_cmd_slot_i,
  input dram_addr_t     slot_cmd_addr_i,
  input logic           load_req_ready_i,
  input logic           load_rsp_valid_i,
  input cgn_dma_rdata_t load_rsp_i
);

  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  assign rst_n = rst_ni && !first_q;

  cgn_mtab #(
    .Cfg(CgnDefaultCfg)
  ) u_mtab (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .slot_cmd_valid_i    (slot_cmd_valid_i),
    .slot_cmd_op_i       (cgn_slot_cmd_e'(slot_cmd_op_i)),
    .slot_cmd_slot_i     (slot_cmd_slot_i),
    .slot_cmd_addr_i     (slot_cmd_addr_i),
    .slot_cmd_rsp_valid_o(),
    .slot_cmd_rsp_o      (),
    .slot_load_result_o  (),
    .slot_refs_o         (),
    .load_busy_o         (),
    .evt_slot_done_o     (),
    .evt_slot_empty_o    (),
    .slot_info_o         (),
    .slot_ok_o           (),
    .acq_valid_i         (1'b0),
    .acq_slot_i          ('0),
    .rel_valid_i         (1'b0),
    .rel_slot_i          ('0),
    .load_req_valid_o    (),
    .load_req_o          (),
    .load_req_ready_i    (load_req_ready_i),
    .load_rsp_valid_i    (load_rsp_valid_i),
    .load_rsp_i          (load_rsp_i),
    .load_rsp_ready_o    (),
    .prog_req_valid_i    (1'b0),
    .prog_req_slot_i     ('0),
    .prog_req_layer_i    ('0),
    .prog_rsp_valid_o    (),
    .prog_rsp_o          (),
    .qual_req_valid_i    ('0),
    .qual_req_slot_i     ('{default: '0}),
    .qual_req_index_i    ('{default: '0}),
    .qual_rsp_o          ()
  );

  always_comb begin
    if (rst_n) begin
      assert (`M25_ENGINE_OK(u_mtab));
    end
  end

  // VERIFY beats reach the engine, where the mutated line differs
  always_comb begin
    if (rst_n) begin
      cover (u_mtab.u_engine.beat_valid_q && u_mtab.u_engine.verify_q &&
             u_mtab.u_engine.beat_idx_q == 6'd1);
    end
  end

endmodule
