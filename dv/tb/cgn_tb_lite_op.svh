// =============================================================================
// cgn_tb_lite_op.svh
// One AXI4-Lite register access
// =============================================================================

class cgn_tb_lite_op;
  bit                 write;
  logic        [31:0] addr;
  logic        [31:0] data;
  logic        [ 3:0] strb     = 4'hF;
  logic        [ 1:0] resp;
  logic        [31:0] rdata;
  int unsigned        delay;
  bit                 done;
  bit                 aborted;
  bit                 aw_done;
  bit                 w_done;
  int unsigned        w_skew;
  longint unsigned    aw_cycle;
  longint unsigned    w_cycle;
  longint unsigned    done_cycle;
  longint unsigned    issue_at;
endclass
