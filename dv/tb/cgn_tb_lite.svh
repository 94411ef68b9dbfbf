// =============================================================================
// cgn_tb_lite.svh
// AXI4-Lite register master with random delays
// =============================================================================

class cgn_tb_lite;

  virtual cgn_tb_if vif;

  int unsigned      max_delay         = 3;
  int unsigned      ready_percent     = 70;
  bit               no_delay          = 0;

  cgn_tb_lite_op    queue        [$];
  cgn_tb_lite_op    current;
  cgn_tb_lite_op    side;
  cgn_tb_lite_op    side_next;
  cgn_lite_req_t    req;
  int unsigned      wait_cycles;

  // Raw mode drives each channel from its own queue, so several accesses can be in flight and
  // valid can be held through a reset. The test sets the B and R ready levels.
  bit               raw_mode;
  bit               raw_b_ready;
  bit               raw_r_ready;
  cgn_tb_lite_op    raw_aw       [$];
  cgn_tb_lite_op    raw_w        [$];
  cgn_tb_lite_op    raw_ar       [$];
  cgn_tb_lite_op    raw_b_wait   [$];
  cgn_tb_lite_op    raw_r_wait   [$];
  int unsigned      raw_reset_accepts;
  int unsigned      raw_reset_responses;
  int unsigned      raw_stray;

  function new(virtual cgn_tb_if tb_vif);
    vif = tb_vif;
    req = '0;
  endfunction

  function void abort_all();
    if (current != null) begin
      current.aborted = 1;
      current.done    = 1;
      current         = null;
    end
    foreach (queue[i]) begin
      queue[i].aborted = 1;
      queue[i].done    = 1;
    end
    queue.delete();
    if (side != null) begin
      side.aborted = 1;
      side.done    = 1;
      side         = null;
    end
    if (side_next != null) begin
      side_next.aborted = 1;
      side_next.done    = 1;
      side_next         = null;
    end
    req = '0;
  endfunction

  // ---------------------------------------------------------------------------
  // One clock edge; rst_next is the reset level of the coming cycle
  // ---------------------------------------------------------------------------
  function void tick(cgn_lite_rsp_t rsp, bit rst_now, bit rst_next);
    if (raw_mode) begin
      raw_tick(rsp, rst_now);
      return;
    end
    if (rst_now) begin
      bit side_read = (side != null && side.aw_done);
      if (rsp.b_valid && !(current != null && current.write && current.aw_done && current.w_done)) begin
        tb_fail("AXI-Lite: B response without a write");
      end
      if (rsp.r_valid && !(current != null && !current.write && current.aw_done) && !side_read) begin
        tb_fail("AXI-Lite: R response without a read");
      end

      // A read issued beside a write owns the AR and R channels.
      if (side != null) begin
        if (req.ar_valid && rsp.ar_ready) begin
          side.aw_done  = 1;
          side.aw_cycle = vif.cycle;
          req.ar_valid  = 0;
        end else if (req.r_ready && rsp.r_valid && side_read) begin
          side.resp       = rsp.r.resp;
          side.rdata      = rsp.r.data;
          side.done       = 1;
          side.done_cycle = vif.cycle;
          side            = null;
        end
      end

      if (current != null) begin
        if (req.aw_valid && rsp.aw_ready) begin
          current.aw_done  = 1;
          current.aw_cycle = vif.cycle;
          req.aw_valid     = 0;
        end
        if (req.w_valid && rsp.w_ready) begin
          current.w_done  = 1;
          current.w_cycle = vif.cycle;
          req.w_valid     = 0;
        end
        if (side == null && req.ar_valid && rsp.ar_ready) begin
          current.aw_done = 1;
          req.ar_valid    = 0;
        end
        if (req.b_ready && rsp.b_valid) begin
          current.resp       = rsp.b_resp;
          current.done       = 1;
          current.done_cycle = vif.cycle;
          current            = null;
        end else if (req.r_ready && rsp.r_valid && !side_read) begin
          current.resp       = rsp.r.resp;
          current.rdata      = rsp.r.data;
          current.done       = 1;
          current.done_cycle = vif.cycle;
          current            = null;
        end
      end
    end

    if (!rst_next) begin
      abort_all();
      return;
    end

    if (current == null && queue.size() > 0) begin
      current     = queue.pop_front();
      wait_cycles = current.delay;
    end

    req.b_ready = no_delay || ($urandom_range(99, 0) < ready_percent);
    req.r_ready = no_delay || ($urandom_range(99, 0) < ready_percent);
    if (current == null) return;

    // A timed access raises its valid signals in cycle issue_at and not before.
    if (current.issue_at != 0 && vif.cycle + 1 < current.issue_at) return;

    if (wait_cycles > 0) begin
      wait_cycles--;
      return;
    end

    if (current.write) begin
      if (!current.aw_done && !req.aw_valid) begin
        req.aw_valid = 1;
        req.aw.addr  = current.addr;
        req.aw.prot  = '0;
        if (side_next != null) begin
          side         = side_next;
          side_next    = null;
          req.ar_valid = 1;
          req.ar.addr  = side.addr;
          req.ar.prot  = '0;
        end
      end
      if (!current.w_done && !req.w_valid) begin
        if (current.w_skew > 0) begin
          current.w_skew--;
        end else begin
          req.w_valid = 1;
          req.w.data  = current.data;
          req.w.strb  = current.strb;
        end
      end
    end else if (!current.aw_done && !req.ar_valid) begin
      req.ar_valid = 1;
      req.ar.addr  = current.addr;
      req.ar.prot  = '0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Raw mode
  // ---------------------------------------------------------------------------
  function void raw_tick(cgn_lite_rsp_t rsp, bit rst_now);
    cgn_tb_lite_op op;
    if (!rst_now) begin
      if ((req.aw_valid && rsp.aw_ready) || (req.w_valid && rsp.w_ready) ||
          (req.ar_valid && rsp.ar_ready)) begin
        raw_reset_accepts++;
      end
      if (rsp.b_valid || rsp.r_valid) raw_reset_responses++;
    end else begin
      if (req.aw_valid && rsp.aw_ready) begin
        op          = raw_aw.pop_front();
        op.aw_done  = 1;
        op.aw_cycle = vif.cycle;
        if (op.w_done) raw_b_wait.push_back(op);
      end
      if (req.w_valid && rsp.w_ready) begin
        op         = raw_w.pop_front();
        op.w_done  = 1;
        op.w_cycle = vif.cycle;
        if (op.aw_done) raw_b_wait.push_back(op);
      end
      if (req.ar_valid && rsp.ar_ready) begin
        op          = raw_ar.pop_front();
        op.aw_done  = 1;
        op.aw_cycle = vif.cycle;
        raw_r_wait.push_back(op);
      end
      if (req.b_ready && rsp.b_valid) begin
        if (raw_b_wait.size() == 0) begin
          raw_stray++;
          tb_fail("AXI-Lite: B response without a write taken");
        end else begin
          op            = raw_b_wait.pop_front();
          op.resp       = rsp.b_resp;
          op.done       = 1;
          op.done_cycle = vif.cycle;
        end
      end
      if (req.r_ready && rsp.r_valid) begin
        if (raw_r_wait.size() == 0) begin
          raw_stray++;
          tb_fail("AXI-Lite: R response without a read taken");
        end else begin
          op            = raw_r_wait.pop_front();
          op.resp       = rsp.r.resp;
          op.rdata      = rsp.r.data;
          op.done       = 1;
          op.done_cycle = vif.cycle;
        end
      end
    end

    req.aw_valid = raw_aw.size() > 0;
    if (req.aw_valid) req.aw.addr = raw_aw[0].addr;
    req.aw.prot  = '0;
    req.w_valid  = raw_w.size() > 0;
    if (req.w_valid) begin
      req.w.data = raw_w[0].data;
      req.w.strb = raw_w[0].strb;
    end
    req.ar_valid = raw_ar.size() > 0;
    if (req.ar_valid) req.ar.addr = raw_ar[0].addr;
    req.ar.prot  = '0;
    req.b_ready  = raw_b_ready;
    req.r_ready  = raw_r_ready;
  endfunction

  function void raw_start();
    abort_all();
    raw_aw.delete();
    raw_w.delete();
    raw_ar.delete();
    raw_b_wait.delete();
    raw_r_wait.delete();
    raw_reset_accepts   = 0;
    raw_reset_responses = 0;
    raw_stray           = 0;
    raw_b_ready         = 1;
    raw_r_ready         = 1;
    raw_mode            = 1;
  endfunction

  function void raw_stop();
    raw_mode = 0;
    req      = '0;
  endfunction

  // Accesses whose response a reset has dropped
  function void raw_forget();
    raw_b_wait.delete();
    raw_r_wait.delete();
  endfunction

  function cgn_tb_lite_op raw_write(logic [31:0] addr, logic [31:0] data, bit push_aw = 1,
                                    bit push_w = 1);
    cgn_tb_lite_op op = make_op(1'b1, addr, data, 4'hF);
    if (push_aw) raw_aw.push_back(op);
    if (push_w) raw_w.push_back(op);
    return op;
  endfunction

  function cgn_tb_lite_op raw_read(logic [31:0] addr);
    cgn_tb_lite_op op = make_op(1'b0, addr, '0, 4'hF);
    raw_ar.push_back(op);
    return op;
  endfunction

  // ---------------------------------------------------------------------------
  // Blocking accesses
  // ---------------------------------------------------------------------------
  function cgn_tb_lite_op make_op(bit write, logic [31:0] addr, logic [31:0] data,
                                  logic [3:0] strb);
    cgn_tb_lite_op op = new();
    op.write  = write;
    op.addr   = addr;
    op.data   = data;
    op.strb   = strb;
    op.delay  = no_delay ? 0 : $urandom_range(max_delay, 0);
    op.w_skew = no_delay ? 0 : $urandom_range(2, 0);
    return op;
  endfunction

  task automatic wait_done(cgn_tb_lite_op op);
    while (!op.done) @(posedge vif.clk_i);
  endtask

  task automatic write(logic [31:0] addr, logic [31:0] data, output logic [1:0] resp,
                       input logic [3:0] strb = 4'hF);
    cgn_tb_lite_op op = make_op(1'b1, addr, data, strb);
    queue.push_back(op);
    wait_done(op);
    resp = op.aborted ? AxiRespSlverr : op.resp;
  endtask

  task automatic read(logic [31:0] addr, output logic [31:0] data, output logic [1:0] resp);
    cgn_tb_lite_op op = make_op(1'b0, addr, '0, 4'hF);
    queue.push_back(op);
    wait_done(op);
    data = op.rdata;
    resp = op.aborted ? AxiRespSlverr : op.resp;
  endtask

  // Drives AW, W and AR in one cycle; the read waits beside the write, not behind it.
  task automatic write_with_read(logic [31:0] write_addr, logic [31:0] data, logic [31:0] read_addr,
                                 output cgn_tb_lite_op write_op, output cgn_tb_lite_op read_op);
    write_op        = make_op(1'b1, write_addr, data, 4'hF);
    read_op         = make_op(1'b0, read_addr, '0, 4'hF);
    write_op.delay  = 0;
    write_op.w_skew = 0;
    while (current != null || queue.size() > 0 || side != null) @(posedge vif.clk_i);
    side_next = read_op;
    queue.push_back(write_op);
    wait_done(write_op);
    wait_done(read_op);
  endtask

  function cgn_tb_lite_op post_write_now(logic [31:0] addr, logic [31:0] data);
    cgn_tb_lite_op op = make_op(1'b1, addr, data, 4'hF);
    op.delay  = 0;
    op.w_skew = 0;
    queue.push_back(op);
    return op;
  endfunction

  // Raises AWVALID and WVALID together in cycle issue_at. The port must be free by then, so the
  // caller waits for every earlier access first.
  function cgn_tb_lite_op post_write_at(logic [31:0] addr, logic [31:0] data,
                                        longint unsigned issue_at);
    cgn_tb_lite_op op = make_op(1'b1, addr, data, 4'hF);
    op.delay    = 0;
    op.w_skew   = 0;
    op.issue_at = issue_at;
    queue.push_back(op);
    return op;
  endfunction

  function bit idle();
    return current == null && queue.size() == 0 && side == null && side_next == null;
  endfunction

  // Queues an access that is driven as soon as the coming cycle is out of reset.
  function cgn_tb_lite_op post_read_now(logic [31:0] addr);
    cgn_tb_lite_op op = make_op(1'b0, addr, '0, 4'hF);
    op.delay = 0;
    queue.push_back(op);
    return op;
  endfunction

endclass
