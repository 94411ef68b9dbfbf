// =============================================================================
// cgn_tb_chunk.svh
// One posted descriptor and its expected completion
// =============================================================================

class cgn_tb_chunk;
  int unsigned             seq;
  cgn_desc_t               desc;
  cgn_status_e             expect_status;
  bit                      allow_bus;
  bit                      expect_bus;
  bit                      sticky_result;
  bit              [255:0] predicted;
  int                      handle         = -1;
  int unsigned             beam;
  int unsigned             mad_floor;
  longint unsigned         post_cycle;
  longint unsigned         cpl_cycle;
  bit                      dump;
endclass
