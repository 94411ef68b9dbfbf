// =============================================================================
// tb_cgn_mtab.sv
// Unit testbench for the model table
// =============================================================================

module tb_cgn_mtab;
  import cgn_pkg::*;

`ifdef TB_PNR_CFG
  localparam cgn_cfg_t Cfg = CgnPnrCfg;
`else
  localparam cgn_cfg_t Cfg = CgnDefaultCfg;
`endif

  localparam int unsigned NumSlots = Cfg.NumSlots;
  localparam int unsigned NumLanes = Cfg.NumLanes;
  localparam int unsigned Dim = Cfg.ArrayDim;
  localparam int unsigned MaxLayers = Cfg.MaxLayers;
  localparam int unsigned RobDepth = Cfg.RobDepth;
  localparam longint StagingBase = longint'(Cfg.SpadBytes) - 6144 - longint'(Cfg.RawAreas) * 10240;
  localparam int unsigned ImageBeats = 41;
  localparam int unsigned RunCycles = 150000;
  localparam int unsigned Watchdog = 1000000;
  localparam int unsigned MaxPrint = 20;
  localparam longint ParamBytes = 8448;
  localparam longint AddrLimit = 64'd1 << 40;
  localparam longint RandomTileCap = 16384;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                              clk;
  logic                              rst_n;

  logic                              slot_cmd_valid;
  cgn_slot_cmd_e                     slot_cmd_op;
  logic             [           7:0] slot_cmd_slot;
  dram_addr_t                        slot_cmd_addr;
  logic                              slot_cmd_rsp_valid;
  cgn_cmd_result_e                   slot_cmd_rsp;
  cgn_load_result_e                  slot_load_result   [NumSlots];
  logic             [    CtxWidth:0] slot_refs          [NumSlots];
  logic                              load_busy;
  logic                              evt_slot_done;
  logic                              evt_slot_empty;
  cgn_slot_info_t                    slot_info          [NumSlots];
  logic             [  NumSlots-1:0] slot_ok;
  logic                              acq_valid;
  slot_id_t                          acq_slot;
  logic                              rel_valid;
  slot_id_t                          rel_slot;
  logic                              load_req_valid;
  cgn_dma_req_t                      load_req;
  logic                              load_req_ready;
  logic                              load_rsp_valid;
  cgn_dma_rdata_t                    load_rsp;
  logic                              load_rsp_ready;
  logic                              prog_req_valid;
  slot_id_t                          prog_req_slot;
  logic             [LayerWidth-1:0] prog_req_layer;
  logic                              prog_rsp_valid;
  cgn_layer_t                        prog_rsp;
  logic             [  NumLanes-1:0] qual_req_valid;
  slot_id_t                          qual_req_slot      [NumLanes];
  logic             [           7:0] qual_req_index     [NumLanes];
  logic             [           7:0] qual_rsp           [NumLanes];

  cgn_mtab #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .slot_cmd_valid_i    (slot_cmd_valid),
    .slot_cmd_op_i       (slot_cmd_op),
    .slot_cmd_slot_i     (slot_cmd_slot),
    .slot_cmd_addr_i     (slot_cmd_addr),
    .slot_cmd_rsp_valid_o(slot_cmd_rsp_valid),
    .slot_cmd_rsp_o      (slot_cmd_rsp),
    .slot_load_result_o  (slot_load_result),
    .slot_refs_o         (slot_refs),
    .load_busy_o         (load_busy),
    .evt_slot_done_o     (evt_slot_done),
    .evt_slot_empty_o    (evt_slot_empty),
    .slot_info_o         (slot_info),
    .slot_ok_o           (slot_ok),
    .acq_valid_i         (acq_valid),
    .acq_slot_i          (acq_slot),
    .rel_valid_i         (rel_valid),
    .rel_slot_i          (rel_slot),
    .load_req_valid_o    (load_req_valid),
    .load_req_o          (load_req),
    .load_req_ready_i    (load_req_ready),
    .load_rsp_valid_i    (load_rsp_valid),
    .load_rsp_i          (load_rsp),
    .load_rsp_ready_o    (load_rsp_ready),
    .prog_req_valid_i    (prog_req_valid),
    .prog_req_slot_i     (prog_req_slot),
    .prog_req_layer_i    (prog_req_layer),
    .prog_rsp_valid_o    (prog_rsp_valid),
    .prog_rsp_o          (prog_rsp),
    .qual_req_valid_i    (qual_req_valid),
    .qual_req_slot_i     (qual_req_slot),
    .qual_req_index_i    (qual_req_index),
    .qual_rsp_o          (qual_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Scoreboard counters
  // ---------------------------------------------------------------------------
  int unsigned passed;
  int unsigned failed;
  longint      cycle;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MaxPrint) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // DRAM with error injection, 32-byte beats
  // ---------------------------------------------------------------------------
  bit [255:0] mem[longint];
  bit         bad[longint];

  function automatic bit [255:0] read_beat(longint addr);
    longint idx = addr >> 5;
    return mem.exists(idx) ? mem[idx] : '0;
  endfunction

  function automatic bit range_bad(longint addr, longint beats);
    for (longint b = 0; b < beats; b++) begin
      if (bad.exists((addr >> 5) + b)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // CRC-32, a byte at a time from a table of the bitwise steps
  // ---------------------------------------------------------------------------
  bit [31:0] crc_table[256];
  bit        crc_table_ready;

  function automatic bit [31:0] crc_byte(bit [31:0] crc, bit [7:0] data);
    if (!crc_table_ready) begin
      for (int b = 0; b < 256; b++) begin
        bit [31:0] entry = 32'(b);
        for (int i = 0; i < 8; i++) entry = entry[0] ? (entry >> 1) ^ 32'hEDB8_8320 : entry >> 1;
        crc_table[b] = entry;
      end
      crc_table_ready = 1'b1;
    end
    return (crc >> 8) ^ crc_table[crc[7:0]^data];
  endfunction

  function automatic bit [31:0] crc_beats(longint addr, longint beats);
    bit [ 31:0] crc = '1;
    bit [255:0] word;
    for (longint b = 0; b < beats; b++) begin
      word = read_beat(addr + 32 * b);
      for (int i = 0; i < 32; i++) crc = crc_byte(crc, word[8*i+:8]);
    end
    return ~crc;
  endfunction

  // The reference model works in int arithmetic on the narrower fields of the
  // block and indexes slot arrays with ints
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Model images
  // ---------------------------------------------------------------------------
  typedef struct {
    longint    addr;
    longint    weight_addr;
    longint    weight_bytes;
    int        layers;
    bit [15:0] input_scale;
    bit        prog_ok;
    bit        crc_ok;
    int        max_samples;
  } image_t;

  image_t image[$];
  longint image_next;
  longint weight_next;

  function automatic longint fm_bytes(int channels, longint steps);
    if (channels >= Dim)
      return longint'((channels + int'(Dim) - 1) / int'(Dim)) * longint'(Dim) * steps;
    return ((longint'(channels) * steps + longint'(Dim) - 1) / longint'(Dim)) * longint'(Dim);
  endfunction

  function automatic longint row_bytes(int channels);
    if (channels >= Dim) return longint'((channels + int'(Dim) - 1) / int'(Dim)) * longint'(Dim);
    return longint'(channels);
  endfunction

  function automatic longint align_up(longint bytes);
    return (bytes + longint'(Dim) - 1) / longint'(Dim) * longint'(Dim);
  endfunction

  function automatic bit apart(longint base_a, longint size_a, longint base_b, longint size_b);
    return (base_a + size_a <= base_b) || (base_b + size_b <= base_a);
  endfunction

  // Tile bytes of a layer, output groups times row groups of section 7.4
  function automatic longint tile_bytes(int cin, int cout, int k, int d);
    longint out_groups = (cout + Dim - 1) / Dim;
    longint row_groups;
    if (cin < 1) return 0;
    if (cin >= Dim) row_groups = k * ((cin + Dim - 1) / Dim);
    else if (d == 1) row_groups = (k + Dim / cin - 1) / (Dim / cin);
    else row_groups = k;
    return out_groups * row_groups * Dim * Dim;
  endfunction

  // Program rules, written out from the model image definition
  function automatic bit program_ok(longint addr, output int max_samples);
    cgn_model_hdr_t hdr = cgn_model_hdr_t'(read_beat(addr));
    cgn_layer_t     rec;
    longint         steps_in;
    longint         steps_out;
    longint         product;
    int             prev_cout;
    bit             ok = 1'b1;
    bit             first;
    bit             last;
    int             layers = hdr.layers;

    max_samples = 0;
    if (hdr.magic != 32'h314E_4743) ok = 1'b0;
    if (hdr.array_dim != 8'(Dim)) ok = 1'b0;
    if (layers < 1 || layers > MaxLayers) return 1'b0;
    if (hdr.weight_bytes % 32 != 0) ok = 1'b0;
    if (hdr.weight_addr % 32 != 0) ok = 1'b0;
    if (hdr.weight_addr[63:40] != '0) ok = 1'b0;
    if (longint'(hdr.weight_addr[39:0]) + longint'(hdr.weight_bytes) > AddrLimit) ok = 1'b0;

    steps_in  = Cfg.MaxSamples;
    product   = 1;
    prev_cout = 0;
    for (int l = 0; l < layers; l++) begin
      int k, s, d, p, cin, cout;
      rec = cgn_layer_t'(read_beat(addr + 32 + 32 * l));
      first = (l == 0);
      last = (l == layers - 1);
      k = rec.kernel;
      s = rec.stride;
      d = rec.dilation;
      p = rec.pad;
      cin = rec.cin;
      cout = rec.cout;
      if (rec.reserved != '0) ok = 1'b0;
      if (rec.op > 1) ok = 1'b0;
      if (rec.act > 2) ok = 1'b0;
      if (k < 1 || k > 15) ok = 1'b0;
      if (s < 1 || s > 6) ok = 1'b0;
      if (d < 1 || d > 8) ok = 1'b0;
      if (cin < 1 || cin > 256 || cout < 1 || cout > 256) ok = 1'b0;
      if (p > (k - 1) * d) ok = 1'b0;
      if (first && cin != 1) ok = 1'b0;
      if (!first && cin != prev_cout) ok = 1'b0;
      if (last && cout != 5) ok = 1'b0;
      if (rec.op == 1) begin
        int dk = rec.dw_kernel;
        int dd = rec.dw_dilation;
        if (dk < 1 || dk > 15 || dd < 1 || dd > 8) ok = 1'b0;
        if (rec.dw_pad > (dk - 1) * dd) ok = 1'b0;
        if (k != 1 || s != 1 || d != 1 || p != 0) ok = 1'b0;
      end
      if (rec.residual && cout < Dim) ok = 1'b0;

      // parameter block and tiles inside the weight image
      if (rec.param_off % 32 != 0 || rec.tile_off % 32 != 0) ok = 1'b0;
      if (longint'(rec.param_off) + ParamBytes > longint'(hdr.weight_bytes)) ok = 1'b0;
      if (longint'(rec.tile_off) + tile_bytes(cin, cout, k, d) > longint'(hdr.weight_bytes)) begin
        ok = 1'b0;
      end

      if (s < 1) s = 1;
      steps_out = (steps_in + s - 1) / s;
      product   = product * s;
      if (product > 100000) product = 100000;

      if (!first) begin
        if (rec.in_base % Dim != 0) ok = 1'b0;
        if (rec.in_base + fm_bytes(cin, steps_in) > StagingBase) ok = 1'b0;
      end
      if (!last) begin
        if (rec.out_base % Dim != 0) ok = 1'b0;
        if (rec.out_base + fm_bytes(cout, steps_out) > StagingBase) ok = 1'b0;
        if (rec.residual) begin
          if (rec.res_base % Dim != 0) ok = 1'b0;
          if (rec.res_base + fm_bytes(cout, steps_out) > StagingBase) ok = 1'b0;
        end
      end
      if (rec.op == 1) begin
        if (rec.dw_base % Dim != 0) ok = 1'b0;
        if (rec.dw_base + ((steps_in <= Cfg.AccDepth) ? steps_in : 2 * Cfg.AccDepth)
            * row_bytes((cin + Dim - 1) / Dim * Dim) > StagingBase) ok = 1'b0;
      end

      // regions of one layer apart, at their exact sizes
      begin
        longint in_size = row_bytes(cin) * steps_in;
        longint out_size = row_bytes(cout) * steps_out;
        longint dw_size = row_bytes((cin + Dim - 1) / Dim * Dim) *
                          ((steps_in <= Cfg.AccDepth) ? steps_in : 2 * Cfg.AccDepth);
        bit need_out = !last;
        bit need_res = !last && rec.residual;
        bit need_dw = (rec.op == 1);
        if (need_out && !first && !apart(rec.out_base, out_size, rec.in_base, in_size)) ok = 1'b0;
        if (need_res && !apart(rec.out_base, out_size, rec.res_base, out_size)) ok = 1'b0;
        if (need_out && need_dw && !apart(rec.out_base, out_size, rec.dw_base, dw_size)) ok = 1'b0;
        if (need_dw && !first && !apart(rec.dw_base, dw_size, rec.in_base, in_size)) ok = 1'b0;
        if (need_dw && need_res && !apart(rec.dw_base, dw_size, rec.res_base, out_size)) ok = 1'b0;
      end
      prev_cout = cout;
      steps_in  = steps_out;
    end
    max_samples = (product * Cfg.MaxFrames < Cfg.MaxSamples) ? int'(product * Cfg.MaxFrames)
                                                              : int'(Cfg.MaxSamples);
    return ok;
  endfunction

  function automatic longint rand_base(longint size);
    int unsigned pick = $urandom_range(0, 9);
    longint      room;
    if (pick < 4) return 0;
    room = StagingBase - size;
    if (room < 0) return 0;
    if (pick < 7) return ((longint'($urandom) % (room / Dim + 1)) * Dim);
    if (pick < 9) return (room / Dim) * Dim;
    return (room / Dim) * Dim + Dim;
  endfunction

  // Regions of one layer back to back in a random order from a random start, the
  // residual region on the input region in a third of the layers
  function automatic void place_apart(inout cgn_layer_t rec, input longint in_size,
                                      input longint out_size, input longint dw_size);
    longint size[4];
    longint base[4];
    int     order[4];
    bit     share = ($urandom_range(0, 2) == 0);
    longint total = 0;
    longint start;
    size[0] = align_up(in_size);
    size[1] = align_up(out_size);
    size[2] = share ? 0 : align_up(out_size);
    size[3] = align_up(dw_size);
    for (int i = 0; i < 4; i++) begin
      order[i] = i;
      total += size[i];
    end
    for (int i = 3; i > 0; i--) begin
      int j = $urandom_range(0, i);
      int t = order[i];
      order[i] = order[j];
      order[j] = t;
    end
    start = 0;
    if (total < StagingBase) start = Dim * (longint'($urandom) % ((StagingBase - total) / Dim + 1));
    for (int i = 0; i < 4; i++) begin
      base[order[i]] = start;
      start += size[order[i]];
    end
    rec.in_base  = 20'(base[0]);
    rec.out_base = 20'(base[1]);
    rec.res_base = share ? rec.in_base : 20'(base[2]);
    rec.dw_base  = 20'(base[3]);
  endfunction

  // Mostly legal programs, with a broken rule in a fifth of the images and a CRC
  // that differs in another fifth, independently
  function automatic int build_image();
    image_t img;
    cgn_model_hdr_t hdr;
    cgn_layer_t rec;
    bit [255:0] word;
    int layers = $urandom_range(1, 6);
    int cin = 1;
    longint steps = Cfg.MaxSamples;
    int fault = ($urandom_range(0, 9) < 2) ? $urandom_range(1, 21) : 0;
    int crc_fault = ($urandom_range(0, 9) < 2) ? $urandom_range(15, 16) : 0;
    int fault_layer = $urandom_range(0, layers - 1);
    longint weight_need = ParamBytes;
    longint weight_beats;
    bit [31:0] crc;

    img.addr         = image_next + 32 * $urandom_range(0, 200);
    image_next       = img.addr + 2048;
    img.layers       = layers;
    img.input_scale  = 16'($urandom);

    // layer records
    for (int l = 0; l < 32; l++) begin
      rec = cgn_layer_t'({
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      });
      if (l < layers) begin
        bit last = (l == layers - 1);
        int k, s, d, cout;
        rec.op = (!last && $urandom_range(0, 3) == 0) ? OpDwpw : OpConv;
        rec.act = cgn_act_e'($urandom_range(0, 2));
        rec.cin = 9'(cin);
        cout = last ?
          5 : ($urandom_range(0, 9) == 0 ? $urandom_range(129, 256) : $urandom_range(1, 128));
        rec.cout = 9'(cout);
        if (rec.op == OpDwpw) begin
          k               = 1;
          s               = 1;
          d               = 1;
          rec.pad         = 0;
          rec.dw_kernel   = 4'($urandom_range(1, 15));
          rec.dw_dilation = 4'($urandom_range(1, 8));
          rec.dw_pad      = 8'($urandom_range(0, (rec.dw_kernel - 1) * rec.dw_dilation));
        end else begin
          k = $urandom_range(1, 15);
          s = $urandom_range(1, 3);
          d = $urandom_range(1, 8);
          // Kernels are shortened to keep the weight image, which every VERIFY reads, short
          while (k > 1 && tile_bytes(cin, cout, k, d) > RandomTileCap) k--;
          rec.pad = 8'($urandom_range(0, (k - 1) * d));
        end
        rec.kernel   = 4'(k);
        rec.stride   = 3'(s);
        rec.dilation = 4'(d);
        rec.residual = (cout >= Dim) && ($urandom_range(0, 2) == 0);
        rec.reserved = '0;
        if ($urandom_range(0, 3) != 0) begin
          longint dw_steps = (steps <= Cfg.AccDepth) ? steps : 2 * Cfg.AccDepth;
          place_apart(rec, row_bytes(cin) * steps, row_bytes(cout) * ((steps + s - 1) / s),
                      align_up(row_bytes(cin)) * dw_steps);
          steps = (steps + s - 1) / s;
        end else begin
          steps        = (steps + s - 1) / s;
          rec.in_base  = 20'(rand_base(fm_bytes(cin, steps * s)));
          rec.out_base = 20'(rand_base(fm_bytes(cout, steps)));
          rec.res_base = 20'(rand_base(fm_bytes(cout, steps)));
          rec.dw_base  = 20'(rand_base(2 * Cfg.AccDepth * row_bytes(cin)));
        end

        // Parameter blocks and tiles of all layers share the start of the image
        rec.param_off = 32'(32 * $urandom_range(0, 8));
        rec.tile_off  = 32'(32 * $urandom_range(0, 8));
        if (longint'(rec.param_off) + ParamBytes > weight_need) begin
          weight_need = longint'(rec.param_off) + ParamBytes;
        end
        if (longint'(rec.tile_off) + tile_bytes(cin, cout, k, d) > weight_need) begin
          weight_need = longint'(rec.tile_off) + tile_bytes(cin, cout, k, d);
        end

        if (l == fault_layer) begin
          unique case (fault)
            1:  rec.kernel = 0;
            2:  rec.stride = 3'd7;
            3:  rec.dilation = 4'd9;
            4:  rec.cin = rec.cin + 9'd1;
            5:  rec.cout = last ? 9'd6 : 9'd0;
            6:  rec.pad = 8'((k - 1) * d + 1);
            7:  rec.op = cgn_op_e'(2'd2);
            8:  rec.act = cgn_act_e'(2'd3);
            9: begin
              rec.residual = 1'b1;
              if (rec.cout >= 9'(Dim)) rec.cout = 9'(Dim - 1);
            end
            10: rec.out_base = rec.out_base | 20'(Dim / 2);
            11: rec.op = OpDwpw;
            15: rec.reserved[$urandom_range(0, 53)] = 1'b1;
            16: begin
              unique case ($urandom_range(0, 3))
                0: rec.out_base = rec.in_base;
                1: begin
                  rec.residual = (cout >= Dim);
                  rec.res_base = rec.out_base;
                end
                2: begin
                  rec.op          = OpDwpw;
                  rec.kernel      = 1;
                  rec.stride      = 1;
                  rec.dilation    = 1;
                  rec.pad         = 0;
                  rec.dw_kernel   = 1;
                  rec.dw_dilation = 1;
                  rec.dw_pad      = 0;
                  rec.dw_base     = rec.out_base;
                end
                default: rec.dw_base = rec.in_base;
              endcase
            end
            18: rec.param_off[$urandom_range(0, 4)] = 1'b1;
            19: rec.tile_off[$urandom_range(0, 4)] = 1'b1;
            default: begin
            end
          endcase
        end
        cin = cout;
      end
      mem[(img.addr+32+32*l)>>5] = 256'(rec);
    end

    // quality table
    for (int b = 0; b < 8; b++) begin
      mem[(img.addr+1056+32*b)>>5] = {
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      };
    end

    // Weights, one beat short of what the layers need under fault 20. Beats after
    // the first 160 stay zero to bound the memory of the run.
    weight_beats = weight_need / 32;
    if (fault == 20) weight_beats--;
    else weight_beats += $urandom_range(0, 3);

    img.weight_addr  = weight_next + 32 * $urandom_range(0, 200);
    img.weight_bytes = 32 * weight_beats;
    weight_next      = img.weight_addr + img.weight_bytes + 4096;
    for (longint b = 0; b < weight_beats && b < 160; b++) begin
      mem[(img.weight_addr>>5)+b] = {
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      };
    end

    // header
    crc = '1;
    for (int l = 0; l < layers; l++) begin
      word = read_beat(img.addr + 32 + 32 * l);
      for (int i = 0; i < 32; i++) crc = crc_byte(crc, word[8*i+:8]);
    end
    for (int b = 0; b < 8; b++) begin
      word = read_beat(img.addr + 1056 + 32 * b);
      for (int i = 0; i < 32; i++) crc = crc_byte(crc, word[8*i+:8]);
    end
    hdr = '0;
    hdr.magic = (fault == 12) ? 32'h314E_4744 : 32'h314E_4743;
    hdr.layers = (fault == 13) ? 8'(($urandom_range(0, 1) != 0) ? 0 : MaxLayers + 1) : 8'(layers);
    hdr.array_dim = (fault == 14) ? 8'(Dim / 2) : 8'(Dim);
    hdr.input_scale = img.input_scale;
    hdr.prog_crc = ~crc ^ ((crc_fault == 15) ? 32'h1 : 32'h0);
    hdr.weight_crc = crc_beats(img.weight_addr, weight_beats) ^
                     ((crc_fault == 16) ? 32'h8000 : 32'h0);
    hdr.weight_bytes = 32'(img.weight_bytes);
    hdr.weight_addr = 64'(img.weight_addr);
    if (fault == 17) hdr.weight_addr[$urandom_range(40, 63)] = 1'b1;
    if (fault == 21) hdr.weight_addr = 64'(AddrLimit - img.weight_bytes + 32);
    mem[img.addr>>5] = 256'(hdr);

    img.prog_ok = program_ok(img.addr, img.max_samples);
    img.crc_ok = (crc_fault == 0);

    // occasional bad beats in the image or the weights
    if ($urandom_range(0, 9) == 0) bad[(img.addr>>5)+$urandom_range(0, ImageBeats-1)] = 1'b1;
    if (weight_beats != 0 && $urandom_range(0, 7) == 0) begin
      bad[(img.weight_addr>>5)+$urandom_range(0, int'(weight_beats)-1)] = 1'b1;
    end

    image.push_back(img);
    return image.size() - 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model of the slots
  // ---------------------------------------------------------------------------
  cgn_slot_state_e  m_state        [NumSlots];
  bit               m_verified     [NumSlots];
  bit               m_loaded       [NumSlots];
  cgn_load_result_e m_result       [NumSlots];
  int               m_refs         [NumSlots];
  int               m_image        [NumSlots];
  int               m_pending_image[NumSlots];
  bit               m_eng_busy;
  bit               m_eng_verify;
  int               m_eng_slot;
  bit               m_eng_abort;
  cgn_load_result_e m_eng_expect;

  // ---------------------------------------------------------------------------
  // Event cycles, Interface Specification section 4.4
  // ---------------------------------------------------------------------------
  // Cycles of this block's ports. A command is answered RspLag cycles after its pulse, and
  // SLOT_EMPTY comes EmptyLag cycles after the pulse of a RETIRE or ERASE that leaves the slot
  // without references, or after the release of a RETIRING slot's last reference. SLOT_DONE comes
  // DoneLag cycles after the cycle in which a LOAD or VERIFY takes its last read beat, or, when it
  // has no read to wait for, after the pulse of the VERIFY or of the ERASE that aborts it. A LOAD
  // takes beats in every other cycle, from the cycle after its pulse, and a VERIFY in every cycle.
  // cgn_regs adds one cycle from the SLOT_CMD write to the pulse and none from these outputs to
  // the event cycles, and cgn_dma at least four from an R handshake to the beat on this port.
  localparam int unsigned RspLag   = 1;
  localparam int unsigned EmptyLag = 1;
  localparam int unsigned DoneLag  = 12;

  cgn_cmd_result_e  rsp_due      [longint];
  bit               empty_due    [longint];
  longint           done_due;
  longint           run_start;
  longint           run_beats;
  int               done_kind;
  int unsigned      n_done_kind  [5];

  int unsigned      n_result       [       8];
  int unsigned      n_cmd          [       4];
  int unsigned      n_empty;
  int unsigned      n_prog_reads;
  int unsigned      n_qual_reads;
  int unsigned      n_both;
  int unsigned      n_verified;

  function automatic void model_reset();
    for (int s = 0; s < NumSlots; s++) begin
      m_state[s]         = SlotEmpty;
      m_verified[s]      = 1'b0;
      m_loaded[s]        = 1'b0;
      m_result[s]        = LoadResultNone;
      m_refs[s]          = 0;
      m_image[s]         = -1;
      m_pending_image[s] = -1;
    end
    m_eng_busy     = 1'b0;
    m_eng_abort    = 1'b0;
    rsp_due.delete();
    empty_due.delete();
    done_due       = -1;
    run_start      = 0;
    run_beats      = 0;
  endfunction

  function automatic void model_done();
    cgn_load_result_e r = m_eng_abort ? LoadResultAborted : m_eng_expect;
    m_result[m_eng_slot] = r;
    n_result[r]++;
    if (r == LoadResultOk) begin
      if (m_eng_verify) begin
        m_verified[m_eng_slot] = 1'b1;
        n_verified++;
      end else begin
        m_loaded[m_eng_slot] = 1'b1;
        m_image[m_eng_slot]  = m_pending_image[m_eng_slot];
      end
    end
    m_eng_busy = 1'b0;
  endfunction

  // One cycle of commands and references, in the order the block applies them
  function automatic void model_step(bit cmd_valid, cgn_slot_cmd_e op, int slot, int img, bit acq,
                                     int acq_s, bit rel, int rel_s);
    cgn_cmd_result_e res = CmdResultRefused;
    bit              took_empty = 1'b0;

    if (acq) m_refs[acq_s]++;
    if (rel) m_refs[rel_s]--;

    if (cmd_valid) begin
      if (slot >= NumSlots) begin
        res = CmdResultRange;
      end else begin
        unique case (op)
          SlotCmdLoad:
          if (m_state[slot] == SlotEmpty) res = m_eng_busy ? CmdResultBusy : CmdResultOk;
          SlotCmdVerify: begin
            if (m_state[slot] == SlotLoading && m_loaded[slot]) begin
              res = m_eng_busy ? CmdResultBusy : CmdResultOk;
            end
          end
          SlotCmdActivate: if (m_state[slot] == SlotLoading && m_verified[slot]) res = CmdResultOk;
          SlotCmdRetire: if (m_state[slot] == SlotValid) res = CmdResultOk;
          SlotCmdErase: res = CmdResultOk;
          default: res = CmdResultRefused;
        endcase
      end
      n_cmd[res]++;
      rsp_due[cycle+RspLag] = res;

      if (res == CmdResultOk) begin
        unique case (op)
          SlotCmdLoad: begin
            image_t im = image[img];
            m_state[slot]    = SlotLoading;
            m_verified[slot] = 1'b0;
            m_loaded[slot]   = 1'b0;
            m_result[slot]   = LoadResultRunning;
            m_pending_image[slot] = img;
            m_eng_busy   = 1'b1;
            m_eng_verify = 1'b0;
            m_eng_slot   = slot;
            m_eng_abort  = 1'b0;
            erase_cycle  = -1;
            beats_asked  = 0;
            run_start    = cycle;
            run_beats    = ImageBeats;
            done_due     = -1;
            m_eng_expect = range_bad(im.addr, ImageBeats) ? LoadResultBus : LoadResultOk;
          end
          SlotCmdVerify: begin
            image_t im = image[m_image[slot]];
            m_verified[slot] = 1'b0;
            m_result[slot] = LoadResultRunning;
            m_eng_busy = 1'b1;
            m_eng_verify = 1'b1;
            m_eng_slot = slot;
            m_eng_abort = 1'b0;
            erase_cycle = -1;
            beats_asked = 0;
            run_start   = cycle;
            run_beats   = im.prog_ok ? im.weight_bytes / 32 : 0;
            done_due    = -1;
            if (!im.prog_ok && !im.crc_ok) n_both++;
            if (!im.prog_ok) m_eng_expect = LoadResultProgram;
            else if (range_bad(im.weight_addr, im.weight_bytes / 32)) m_eng_expect = LoadResultBus;
            else if (!im.crc_ok) m_eng_expect = LoadResultCrc;
            else m_eng_expect = LoadResultOk;
          end
          SlotCmdActivate: m_state[slot] = SlotValid;
          SlotCmdRetire, SlotCmdErase: begin
            if (op == SlotCmdErase && m_eng_busy && m_eng_slot == slot && !m_eng_abort) begin
              m_eng_abort = 1'b1;
              erase_cycle = cycle;
            end
            m_verified[slot] = 1'b0;
            m_loaded[slot]   = 1'b0;
            if (m_refs[slot] == 0) begin
              m_state[slot] = SlotEmpty;
              took_empty = 1'b1;
            end else begin
              m_state[slot] = SlotRetiring;
            end
          end
          default: begin
          end
        endcase
      end
    end

    for (int s = 0; s < NumSlots; s++) begin
      if (m_state[s] == SlotRetiring && m_refs[s] == 0) begin
        m_state[s] = SlotEmpty;
        took_empty = 1'b1;
      end
    end
    if (took_empty) begin
      empty_due[cycle+EmptyLag] = 1'b1;
      n_empty++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Load client model: random ready, latency and gaps
  // ---------------------------------------------------------------------------
  // Requests are split as the DMA does, into bursts of up to 16 beats within a
  // 4 KiB page, with at most four bursts outstanding. A request is taken only
  // when the previous one has issued its last burst.
  typedef struct {
    longint addr;
    int     beats;
    bit     err;
    bit     final_burst;
    longint ready_at;
  } burst_t;

  burst_t        held         [       $];
  burst_t        bursts       [       $];
  int            beat_pos;
  int            outstanding;
  bit            rsp_shown;
  longint        erase_cycle;
  longint        beats_asked;
  int unsigned   n_late_reads;

  function automatic void split_request(longint addr, int beats);
    burst_t b;
    while (beats > 0) begin
      int to_page = int'((4096 - (addr & 4095)) / 32);
      b.addr        = addr;
      b.beats       = (beats < 16) ? beats : 16;
      b.beats       = (b.beats < to_page) ? b.beats : to_page;
      b.err         = range_bad(addr, b.beats);
      b.final_burst = (b.beats == beats);
      held.push_back(b);
      addr += 32 * b.beats;
      beats -= b.beats;
    end
  endfunction

  // A burst that leaves after the cycle of the ERASE response is a read the
  // aborted LOAD or VERIFY should not have made
  function automatic void issue_burst();
    burst_t b = held.pop_front();
    if (erase_cycle >= 0 && cycle > erase_cycle + 1) begin
      n_late_reads++;
      check(1'b0, $sformatf("load read at %h issued %0d cycles after the ERASE", b.addr,
                            cycle - erase_cycle));
    end
    b.ready_at = cycle + $urandom_range(2, 40);
    bursts.push_back(b);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and checks
  // ---------------------------------------------------------------------------
  bit            d_cmd_valid;
  cgn_slot_cmd_e d_cmd_op;
  int            d_cmd_slot;
  int            d_cmd_image;
  bit            d_acq;
  int            d_acq_slot;
  bit            d_rel;
  int            d_rel_slot;
  bit            prog_pending;
  int            prog_slot_q;
  int            prog_layer_q;
  bit            qual_pending [NumLanes];
  int            qual_slot_q  [NumLanes];
  int            qual_index_q [NumLanes];
  bit            quiet;
  bit            hold_req;
  bit            force_cmd;
  bit            script_valid;
  cgn_slot_cmd_e script_op;
  int            script_slot;
  int            script_image;
  bit            script_refs;
  int            script_acq;
  int            script_rel;
  bit            script_acq_taken;

  function automatic void pick_command();
    int s = $urandom_range(0, NumSlots - 1);
    int roll = $urandom_range(0, 99);
    d_cmd_valid = 1'b1;
    d_cmd_slot  = s;
    d_cmd_image = -1;
    if (roll < 8) begin
      d_cmd_op   = cgn_slot_cmd_e'($urandom_range(0, 7));
      d_cmd_slot = ($urandom_range(0, 3) == 0) ? $urandom_range(NumSlots, 255) : s;
    end else if (roll < 10) begin
      d_cmd_op = SlotCmdErase;
    end else begin
      unique case (m_state[s])
        SlotEmpty: d_cmd_op = SlotCmdLoad;
        SlotLoading: begin
          if (m_verified[s]) d_cmd_op = SlotCmdActivate;
          else if (m_loaded[s] && m_result[s] != LoadResultRunning && roll < 80)
            d_cmd_op = SlotCmdVerify;
          else if (roll < 90) d_cmd_op = SlotCmdVerify;
          // A running LOAD or VERIFY is erased only by the random commands above,
          // because a VERIFY reads at least the 8,448 bytes of a parameter block
          // and few would finish
          else if (m_result[s] == LoadResultRunning) d_cmd_op = SlotCmdVerify;
          else d_cmd_op = SlotCmdErase;
        end
        SlotValid: d_cmd_op = (roll < 25) ? SlotCmdRetire : SlotCmdActivate;
        default:   d_cmd_op = SlotCmdRetire;
      endcase
    end
    if (d_cmd_op == SlotCmdLoad) begin
      d_cmd_image = build_image();
    end
  endfunction

  function automatic int total_refs();
    int t = 0;
    for (int s = 0; s < NumSlots; s++) t += m_refs[s];
    return t;
  endfunction

  task automatic drive_idle();
    slot_cmd_valid = 1'b0;
    slot_cmd_op    = SlotCmdNone;
    slot_cmd_slot  = '0;
    slot_cmd_addr  = '0;
    acq_valid      = 1'b0;
    acq_slot       = '0;
    rel_valid      = 1'b0;
    rel_slot       = '0;
    prog_req_valid = 1'b0;
    prog_req_slot  = '0;
    prog_req_layer = '0;
    for (int l = 0; l < NumLanes; l++) begin
      qual_req_valid[l] = 1'b0;
      qual_req_slot[l]  = '0;
      qual_req_index[l] = '0;
    end
    load_req_ready = 1'b0;
    load_rsp_valid = 1'b0;
    load_rsp       = '0;
    d_cmd_valid    = 1'b0;
    d_acq          = 1'b0;
    d_rel          = 1'b0;
  endtask

  int ref_slots[$];

  // Inputs change after the falling edge; the same-cycle slot view is read
  // after the command settles, as the command unit does.
  task automatic drive_cycle();
    drive_idle();
    if (script_valid) begin
      script_valid   = 1'b0;
      d_cmd_valid    = 1'b1;
      d_cmd_op       = script_op;
      d_cmd_slot     = script_slot;
      d_cmd_image    = script_image;
      slot_cmd_valid = 1'b1;
      slot_cmd_op    = script_op;
      slot_cmd_slot  = 8'(script_slot);
      slot_cmd_addr  = (script_image >= 0) ? dram_addr_t'(image[script_image].addr) : '0;
    end else if (!quiet && (force_cmd || $urandom_range(0, 5) == 0)) begin
      force_cmd = 1'b0;
      pick_command();
      slot_cmd_valid = 1'b1;
      slot_cmd_op = d_cmd_op;
      slot_cmd_slot = 8'(d_cmd_slot);
      slot_cmd_addr  = (d_cmd_image >= 0) ? dram_addr_t'(image[d_cmd_image].addr)
                                          : dram_addr_t'({$urandom, $urandom}) << 5;
    end

    #1;

    // scripted references, a dispatch taken only while the slot view allows it
    if (script_refs) begin
      script_acq_taken = 1'b0;
      if (script_acq >= 0 && slot_ok[script_acq]) begin
        script_acq_taken = 1'b1;
        d_acq            = 1'b1;
        d_acq_slot       = script_acq;
        acq_valid        = 1'b1;
        acq_slot         = slot_id_t'(script_acq);
      end
      if (script_rel >= 0) begin
        d_rel      = 1'b1;
        d_rel_slot = script_rel;
        rel_valid  = 1'b1;
        rel_slot   = slot_id_t'(script_rel);
      end
      script_acq = -1;
      script_rel = -1;
    end
    if (!quiet && $urandom_range(0, 3) == 0 && total_refs() < RobDepth) begin
      int s = $urandom_range(0, NumSlots - 1);
      if (slot_ok[s]) begin
        d_acq      = 1'b1;
        d_acq_slot = s;
        acq_valid  = 1'b1;
        acq_slot   = slot_id_t'(s);
      end
    end
    if (!script_refs && $urandom_range(0, quiet ? 1 : 4) == 0) begin
      int s = $urandom_range(0, NumSlots - 1);
      if (m_refs[s] > 0) begin
        d_rel      = 1'b1;
        d_rel_slot = s;
        rel_valid  = 1'b1;
        rel_slot   = slot_id_t'(s);
      end
    end

    // program and quality reads of slots held by chunks
    // Reads go to a held slot, because slots are held for short spells and a
    // slot drawn from all of them left the read count short on some seeds.
    ref_slots.delete();
    for (int s = 0; s < NumSlots; s++) if (m_refs[s] > 0) ref_slots.push_back(s);
    if (ref_slots.size() != 0 && $urandom_range(0, 2) == 0) begin
      prog_req_valid = 1'b1;
      prog_req_slot  = slot_id_t'(ref_slots[$urandom_range(0, ref_slots.size() - 1)]);
      prog_req_layer = LayerWidth'($urandom_range(0, MaxLayers - 1));
    end
    for (int l = 0; l < NumLanes; l++) begin
      if (ref_slots.size() != 0 && $urandom_range(0, 1) == 0) begin
        qual_req_valid[l] = 1'b1;
        qual_req_slot[l]  = slot_id_t'(ref_slots[$urandom_range(0, ref_slots.size() - 1)]);
        qual_req_index[l] = 8'($urandom);
      end
    end

    // load client
    load_req_ready = !hold_req && (held.size() == 0) && ($urandom_range(0, 3) != 0);
    if (bursts.size() != 0 && bursts[0].ready_at <= cycle && (rsp_shown || $urandom_range(
        0, 3
      ) != 0)) begin
      rsp_shown      = 1'b1;
      load_rsp_valid = 1'b1;
      load_rsp.data  = read_beat(bursts[0].addr + 32 * beat_pos);
      load_rsp.err   = bursts[0].err;
      load_rsp.last  = (beat_pos == bursts[0].beats - 1) && bursts[0].final_burst;
      load_rsp.ctx   = '0;
    end
  endtask

  // Sampled on the rising edge, before the block's own updates land
  task automatic sample_cycle();
    bit final_beat = 1'b0;

    // SLOT_DONE exactly DoneLag cycles after the last read beat, the VERIFY or the ERASE
    if (evt_slot_done || (m_eng_busy && cycle == done_due)) begin
      string seen = evt_slot_done ? "raised" : "not raised";
      check(evt_slot_done && m_eng_busy && cycle == done_due, $sformatf(
            "SLOT_DONE %s in cycle %0d, expected in cycle %0d", seen, cycle, done_due));
      if (evt_slot_done && m_eng_busy && cycle == done_due) n_done_kind[done_kind]++;
    end

    // Beat pacing of a LOAD or VERIFY while it waits for reads, which decides its SLOT_DONE cycle
    if (m_eng_busy && done_due < 0 && cycle > run_start) begin
      bit ready_ok = (load_rsp_ready == (m_eng_verify || ((cycle - run_start) % 2 == 1)));
      check(ready_ok, ready_ok ? "" : $sformatf(
            "%s beat ready %0d in cycle %0d after the command pulse", m_eng_verify ? "VERIFY" : "LOAD",
            load_rsp_ready, cycle - run_start));
    end

    // engine result first, as the block applied it on the previous edge
    if (evt_slot_done) begin
      check(m_eng_busy, "slot done event without a running load or verify");
      if (m_eng_busy) model_done();
    end

    // responses and events
    check(slot_cmd_rsp_valid == rsp_due.exists(cycle), "command response RspLag cycles after the pulse");
    if (slot_cmd_rsp_valid && rsp_due.exists(cycle)) begin
      check(slot_cmd_rsp == rsp_due[cycle], $sformatf(
            "command response %0d, expected %0d", slot_cmd_rsp, rsp_due[cycle]));
    end
    rsp_due.delete(cycle);
    check(evt_slot_empty == empty_due.exists(cycle),
          "SLOT_EMPTY EmptyLag cycles after the command or the release");
    empty_due.delete(cycle);

    // slot status
    for (int s = 0; s < NumSlots; s++) begin
      check(slot_info[s].state == m_state[s], $sformatf(
            "slot %0d state %0d, expected %0d", s, slot_info[s].state, m_state[s]));
      check(slot_info[s].verified == m_verified[s], $sformatf("slot %0d verified", s));
      check(slot_load_result[s] == m_result[s], $sformatf(
            "slot %0d load result %0d, expected %0d", s, slot_load_result[s], m_result[s]));
      check(int'(slot_refs[s]) == m_refs[s], $sformatf("slot %0d refs", s));
      if (m_state[s] == SlotValid || m_state[s] == SlotRetiring) begin
        image_t im = image[m_image[s]];
        check(
          int'(slot_info[s].layers) == im.layers &&
              slot_info[s].input_scale == im.input_scale &&
              longint'(slot_info[s].weight_addr) == im.weight_addr &&
              longint'(slot_info[s].weight_bytes) == im.weight_bytes &&
              int'(slot_info[s].max_samples) == im.max_samples,
          $sformatf(
          "slot %0d info (max_samples %0d, expected %0d)",
          s,
          slot_info[s].max_samples,
          im.max_samples
          ));
      end
    end
    if (load_busy) check(m_eng_busy, "load busy without a running load or verify");

    // program and quality reads from the previous cycle
    check(prog_rsp_valid == prog_pending, "program response timing");
    if (prog_pending) begin
      check(256'(prog_rsp) == read_beat(image[m_image[prog_slot_q]].addr + 32 + 32 * prog_layer_q),
            $sformatf("program word slot %0d layer %0d", prog_slot_q, prog_layer_q));
      n_prog_reads++;
    end
    for (int l = 0; l < NumLanes; l++) begin
      if (qual_pending[l]) begin
        bit [255:0] word = read_beat(
          image[m_image[qual_slot_q[l]]].addr + 1056 + 32 * (qual_index_q[l] / 32)
        );
        check(qual_rsp[l] == word[8*(qual_index_q[l]%32)+:8], $sformatf(
              "quality lane %0d slot %0d index %0d", l, qual_slot_q[l], qual_index_q[l]));
        n_qual_reads++;
      end
    end
    prog_pending = prog_req_valid;
    prog_slot_q  = prog_req_slot;
    prog_layer_q = prog_req_layer;
    for (int l = 0; l < NumLanes; l++) begin
      qual_pending[l] = qual_req_valid[l];
      qual_slot_q[l]  = qual_req_slot[l];
      qual_index_q[l] = qual_req_index[l];
    end

    // load client, a burst issued one cycle after its request at the earliest
    if (held.size() != 0 && bursts.size() < 4) issue_burst();
    if (load_req_valid && load_req_ready) begin
      bit in_page = (load_req.addr & 40'hFFF) + 32 * load_req.beats <= 4096;
      check(load_req.addr[4:0] == '0 && load_req.beats != '0 && load_req.ctx == '0,
            "load request shape");
      check(in_page, "load request crosses 4 KiB");
      // A request that leaves its 4 KiB page has already failed, and is not served, because a
      // corrupt length could otherwise queue bursts without bound
      if (in_page) begin
        split_request(longint'(load_req.addr), int'(load_req.beats));
      end
      beats_asked += longint'(load_req.beats);
      outstanding++;
      check(outstanding <= 4, "more than four load requests outstanding");
    end
    if (load_rsp_valid && load_rsp_ready) begin
      rsp_shown = 1'b0;
      beat_pos++;
      if (beat_pos == bursts[0].beats) begin
        if (bursts[0].final_burst) begin
          outstanding--;
          final_beat = 1'b1;
        end
        void'(bursts.pop_front());
        beat_pos = 0;
      end
    end

    // commands and references of this cycle
    model_step(d_cmd_valid, d_cmd_op, d_cmd_slot, d_cmd_image, d_acq, d_acq_slot, d_rel,
               d_rel_slot);

    // The run has no read left to wait for once every beat it asked for is taken and it has asked
    // for all of them, or has been aborted
    if (m_eng_busy && done_due < 0 && outstanding == 0 &&
        (m_eng_abort || beats_asked >= run_beats)) begin
      done_due = cycle + DoneLag;
      if (m_eng_abort) done_kind = final_beat ? 3 : 4;
      else if (run_beats == 0) done_kind = 2;
      else done_kind = m_eng_verify ? 1 : 0;
    end
  endtask

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on WIDTHEXPAND */

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  task automatic apply_reset();
    rst_n = 1'b0;
    drive_idle();
    repeat (3) @(posedge clk);
    held.delete();
    bursts.delete();
    rsp_shown    = 1'b0;
    beat_pos     = 0;
    outstanding  = 0;
    erase_cycle  = -1;
    beats_asked  = 0;
    prog_pending = 1'b0;
    for (int l = 0; l < NumLanes; l++) qual_pending[l] = 1'b0;
    model_reset();
    @(negedge clk);
    rst_n     = 1'b1;
    force_cmd = 1'b1;
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) begin
      drive_cycle();
      @(posedge clk);
      cycle++;
      sample_cycle();
      @(negedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed VERIFY cases on slot 0
  // ---------------------------------------------------------------------------
  // Region arithmetic is done in longint, as in the reference model
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off UNUSEDSIGNAL */
  int unsigned n_directed;

  function automatic cgn_layer_t plain_layer(cgn_op_e op, int cin, int cout, int stride,
                                             bit residual);
    cgn_layer_t rec = '0;
    rec.op          = op;
    rec.act         = ActNone;
    rec.residual    = residual;
    rec.kernel      = 4'd1;
    rec.stride      = 3'(stride);
    rec.dilation    = 4'd1;
    rec.cin         = 9'(cin);
    rec.cout        = 9'(cout);
    rec.dw_kernel   = 4'd3;
    rec.dw_dilation = 4'd1;
    rec.dw_pad      = 8'd1;
    return rec;
  endfunction

  // Image of the given layers. The record bit is set in layer 1. A negative beat
  // count gives the smallest image that holds every parameter block and tile, and
  // a negative address places the image after the last one.
  function automatic int chain_image(cgn_layer_t rec[$], int crc_fault, int header_bit,
                                     int record_bit, longint weight_beats,
                                     longint weight_addr = -1);
    image_t         img;
    cgn_model_hdr_t hdr;
    bit     [255:0] word;
    bit     [ 31:0] crc = '1;
    bit             sized;

    if (weight_beats < 0) begin
      longint need = 0;
      foreach (rec[l]) begin
        longint param_end = longint'(rec[l].param_off) + ParamBytes;
        longint tile_end = longint'(rec[l].tile_off) +
                           tile_bytes(rec[l].cin, rec[l].cout, rec[l].kernel, rec[l].dilation);
        if (param_end > need) need = param_end;
        if (tile_end > need) need = tile_end;
      end
      weight_beats = (need + 31) / 32;
    end

    // Weights at a given address are left as they are, because such images may share
    // memory, and an image too large for its CRC must end PROGRAM
    sized            = (weight_beats <= 65536);
    img.addr         = image_next;
    image_next       = image_next + 2048;
    img.weight_addr  = (weight_addr >= 0) ? weight_addr : weight_next;
    img.weight_bytes = 32 * weight_beats;
    if (weight_addr < 0) weight_next = weight_next + 4096 * ((img.weight_bytes + 4095) / 4096);
    img.layers       = rec.size();
    img.input_scale  = 16'h0100;

    for (int l = 0; l < rec.size(); l++) begin
      word = 256'(rec[l]);
      if (l == 1 && record_bit >= 0) word[record_bit] = 1'b1;
      mem[(img.addr+32+32*l)>>5] = word;
      for (int i = 0; i < 32; i++) crc = crc_byte(crc, word[8*i+:8]);
    end
    for (int b = 0; b < 8; b++) begin
      word = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      mem[(img.addr+1056+32*b)>>5] = word;
      for (int i = 0; i < 32; i++) crc = crc_byte(crc, word[8*i+:8]);
    end
    for (longint b = 0; sized && weight_addr < 0 && b < weight_beats; b++) begin
      mem[(img.weight_addr>>5)+b] = {
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      };
    end

    hdr              = '0;
    hdr.magic        = 32'h314E_4743;
    hdr.layers       = 8'(rec.size());
    hdr.array_dim    = 8'(Dim);
    hdr.input_scale  = img.input_scale;
    hdr.prog_crc     = ~crc ^ ((crc_fault == 15) ? 32'h1 : 32'h0);
    hdr.weight_crc   = (sized ? crc_beats(img.weight_addr, weight_beats) : 32'h0) ^
                       ((crc_fault == 16) ? 32'h8000 : 32'h0);
    hdr.weight_bytes = 32'(img.weight_bytes);
    hdr.weight_addr  = 64'(img.weight_addr);
    if (header_bit >= 0) hdr.weight_addr[header_bit] = 1'b1;
    mem[img.addr>>5] = 256'(hdr);

    img.prog_ok = program_ok(img.addr, img.max_samples);
    img.crc_ok  = (crc_fault == 0);
    image.push_back(img);
    return image.size() - 1;
  endfunction

  // Three layers around the middle one under test. Layer 0 writes 3 channels at
  // stride 3, and the final layer reads the middle layer's output.
  function automatic int directed_image(cgn_layer_t middle, longint l0_in, longint final_out,
                                        int crc_fault, int header_bit, int record_bit,
                                        longint weight_beats = -1);
    cgn_layer_t rec[$];

    rec.push_back(plain_layer(OpConv, 1, 3, 3, 1'b0));
    rec.push_back(middle);
    rec.push_back(plain_layer(OpConv, int'(middle.cout), 5, 1, 1'b0));
    rec[0].in_base  = 20'(l0_in);
    rec[0].out_base = middle.in_base;
    rec[2].in_base  = middle.out_base;
    rec[2].out_base = 20'(final_out);
    return chain_image(rec, crc_fault, header_bit, record_bit, weight_beats);
  endfunction

  // Four layers, the two ahead of layer 2 at strides 3 and 6, so that a residual
  // layer of ArrayDim channels fits below the staging area at the small array size.
  // Layer 1 reads its input right after layer 2's input.
  function automatic int short_image(cgn_layer_t under_test, longint short_in);
    cgn_layer_t rec[$];

    rec.push_back(plain_layer(OpConv, 1, 3, 3, 1'b0));
    rec.push_back(plain_layer(OpConv, 3, 3, 6, 1'b0));
    rec.push_back(under_test);
    rec.push_back(plain_layer(OpConv, int'(under_test.cout), 5, 1, 1'b0));
    rec[1].in_base  = under_test.in_base + 20'(short_in);
    rec[1].out_base = under_test.in_base;
    rec[0].out_base = rec[1].in_base;
    rec[3].in_base  = under_test.out_base;
    return chain_image(rec, 0, -1, -1, -1);
  endfunction

  // Four layers with layer 2 under test, behind strides 3 and 6 so that its maps of
  // up to 2 x ArrayDim channels fit below the staging area at either array size.
  // The other layers keep their parameter blocks and tiles at offset 0.
  function automatic int bound_image(int cin, int cout, int kernel, int dilation,
                                     longint param_off, longint tile_off, longint weight_bytes,
                                     longint weight_addr = -1);
    longint     steps = ((longint'(Cfg.MaxSamples) + 2) / 3 + 5) / 6;
    longint     l0_out = align_up(fm_bytes(3, (longint'(Cfg.MaxSamples) + 2) / 3));
    longint     l2_in = align_up(fm_bytes(cin, steps));
    cgn_layer_t rec[$];

    rec.push_back(plain_layer(OpConv, 1, 3, 3, 1'b0));
    rec.push_back(plain_layer(OpConv, 3, cin, 6, 1'b0));
    rec.push_back(plain_layer(OpConv, cin, cout, 1, 1'b0));
    rec.push_back(plain_layer(OpConv, cout, 5, 1, 1'b0));
    rec[0].out_base  = 0;
    rec[1].in_base   = 0;
    rec[1].out_base  = 20'(l0_out);
    rec[2].in_base   = 20'(l0_out);
    rec[2].out_base  = 20'(l0_out + l2_in);
    rec[3].in_base   = 20'(l0_out + l2_in);
    rec[2].kernel    = 4'(kernel);
    rec[2].dilation  = 4'(dilation);
    rec[2].param_off = 32'(param_off);
    rec[2].tile_off  = 32'(tile_off);
    return chain_image(rec, 0, -1, -1, weight_bytes / 32, weight_addr);
  endfunction

  int               d_case_image   [$];
  cgn_load_result_e d_case_expected[$];
  string            d_case_name    [$];

  function automatic void add_case(int img, cgn_load_result_e expected, string what);
    d_case_image.push_back(img);
    d_case_expected.push_back(expected);
    d_case_name.push_back(what);
  endfunction

  // ERASE, LOAD and VERIFY of one image, each followed by the wait for the engine.
  // The cases run from one loop with a single call of run, because Verilator
  // inlines every call of a task with timing controls.
  task automatic run_cases();
    cgn_slot_cmd_e steps[3] = '{SlotCmdErase, SlotCmdLoad, SlotCmdVerify};
    foreach (d_case_image[c]) begin
      int img = d_case_image[c];
      for (int step = 0; step < 3; step++) begin
        int unsigned waited = 0;
        script_valid = 1'b1;
        script_op    = steps[step];
        script_image = (steps[step] == SlotCmdLoad) ? img : -1;
        do begin
          run(1);
          waited++;
        end while ((script_valid || m_eng_busy) && waited < 20000);
        check(!m_eng_busy, {d_case_name[c], ": engine still busy"});
        if (steps[step] == SlotCmdLoad) begin
          check(slot_load_result[0] == LoadResultOk, {d_case_name[c], ": LOAD did not end OK"});
          if (image[img].prog_ok) begin
            check(int'(slot_info[0].max_samples) == image[img].max_samples, $sformatf(
                  "%s: sample limit %0d, expected %0d", d_case_name[c], slot_info[0].max_samples,
                  image[img].max_samples));
          end
        end
      end
      check(image[img].prog_ok == (d_case_expected[c] != LoadResultProgram), {
            d_case_name[c], ": testbench program rules disagree"});
      check(slot_load_result[0] == d_case_expected[c], $sformatf(
            "%s: VERIFY ended %s, expected %s", d_case_name[c], slot_load_result[0].name(),
            d_case_expected[c].name()));
      $display("case %0d %s: %s, expected %s", c, d_case_name[c], slot_load_result[0].name(),
               d_case_expected[c].name());
      n_directed++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // ERASE during a LOAD or VERIFY of slot 0
  // ---------------------------------------------------------------------------
  // The ERASE follows the start by 1, 2, 3 and more cycles until it lands after
  // the result, so it meets the run in every phase: before the first request,
  // with requests still to issue, with only data to come, in the flush and
  // after the result.
  typedef enum int {
    PhaseStart,
    PhaseIssue,
    PhaseData,
    PhaseFlush,
    PhaseDone
  } phase_e;

  int unsigned n_phase[2][5];
  int unsigned n_aborts;

  function automatic phase_e run_phase(longint total_beats);
    if (!m_eng_busy) return PhaseDone;
    if (beats_asked == 0) return PhaseStart;
    if (beats_asked < total_beats) return PhaseIssue;
    if (outstanding != 0) return PhaseData;
    return PhaseFlush;
  endfunction

  task automatic run_aborts(int img);
    for (int kind = 0; kind < 2; kind++) begin
      bit     verify = (kind != 0);
      string  what = verify ? "VERIFY" : "LOAD";
      longint total = verify ? image[img].weight_bytes / 32 : ImageBeats;
      phase_e phase = PhaseStart;
      for (int delay = 1; n_phase[kind][PhaseDone] < 16 && delay < 2000; delay++) begin
        cgn_slot_cmd_e steps[$];
        int unsigned   waited;
        steps.push_back(SlotCmdErase);
        steps.push_back(SlotCmdLoad);
        if (verify) steps.push_back(SlotCmdVerify);
        foreach (steps[i]) begin
          script_valid = 1'b1;
          script_op    = steps[i];
          script_image = (steps[i] == SlotCmdLoad) ? img : -1;
          waited       = 0;
          do begin
            run(1);
            waited++;
          end while (i < steps.size() - 1 && (script_valid || m_eng_busy) && waited < 20000);
        end
        if (verify) check(m_result[0] == LoadResultRunning, "VERIFY after a clean LOAD not taken");
        run(delay - 1);

        // An ERASE in the cycle after the start meets a run that has taken no read, so that the
        // run ends DoneLag cycles after the ERASE
        phase        = run_phase(total);
        script_valid = 1'b1;
        script_op    = SlotCmdErase;
        script_image = -1;
        waited       = 0;
        hold_req     = (delay == 1);
        do begin
          run(1);
          waited++;
        end while ((script_valid || m_eng_busy) && waited < 20000);
        hold_req = 1'b0;
        check(waited <= 400, $sformatf("%s erased after %0d cycles ended %0d cycles later", what,
                                       delay, waited));

        // an ERASE in the cycle of the result finds the run over
        if (erase_cycle < 0) phase = PhaseDone;
        n_phase[kind][phase]++;
        if (phase != PhaseDone) begin
          check(m_result[0] == LoadResultAborted, $sformatf("%s erased after %0d cycles not aborted",
                                                            what, delay));
        end
        n_aborts++;
      end
      for (int p = 0; p < 5; p++) begin
        phase_e named = phase_e'(p);
        check(n_phase[kind][p] != 0, $sformatf("%s never erased in phase %s", what, named.name()));
      end
    end
  endtask

  // The weight image of 8,704 bytes takes 272 beats, several pages
  function automatic int abort_image();
    longint     steps = (longint'(Cfg.MaxSamples) + 2) / 3;
    cgn_layer_t rec = plain_layer(OpConv, 3, Dim, 1, 1'b0);
    rec.out_base = 0;
    rec.in_base  = 20'(Dim * steps);
    return directed_image(rec, 0, 0, 0, -1, -1, 272);
  endfunction

  // MaxLayers layers at stride 6, each reading what the one before wrote. The
  // product of the strides passes 2^13 at the sixth layer and 6^13 is a multiple
  // of 2^13, so the sample limit holds only if the product saturates.
  int deep_img;

  function automatic int deep_image();
    longint     span = align_up(fm_bytes(8, (longint'(Cfg.MaxSamples) + 5) / 6));
    cgn_layer_t rec[$];
    cgn_layer_t layer;
    for (int l = 0; l < MaxLayers; l++) begin
      layer = plain_layer(OpConv, (l == 0) ? 1 : 8, (l == MaxLayers - 1) ? 5 : 8, 6, 1'b0);
      layer.out_base = 20'((l % 2 == 0) ? 0 : span);
      layer.in_base  = 20'((l % 2 == 0) ? span : 0);
      rec.push_back(layer);
    end
    return chain_image(rec, 0, -1, -1, -1);
  endfunction

  // ---------------------------------------------------------------------------
  // Hot swap of slot 1 with its reference count at the top
  // ---------------------------------------------------------------------------
  localparam int unsigned SwapSlot = 1;

  typedef struct {
    cgn_slot_cmd_e   op;
    int              acq;
    int              rel;
    bit              wait_engine;
    cgn_cmd_result_e rsp;
    bit              acq_ok;
    cgn_slot_state_e state;
    int              refs;
    bit              empty;
    string           what;
  } swap_step_t;

  swap_step_t swap[$];

  function automatic void swap_step(cgn_slot_cmd_e op, int acq, int rel, bit wait_engine,
                                    cgn_cmd_result_e rsp, bit acq_ok, cgn_slot_state_e state,
                                    int refs, bit empty, string what);
    swap_step_t step;
    step.op          = op;
    step.acq         = acq;
    step.rel         = rel;
    step.wait_engine = wait_engine;
    step.rsp         = rsp;
    step.acq_ok      = acq_ok;
    step.state       = state;
    step.refs        = refs;
    step.empty       = empty;
    step.what        = what;
    swap.push_back(step);
  endfunction

  // Expected values are those of Interface Specification sections 7.1 and 11
  function automatic void swap_steps();
    int s = SwapSlot;
    swap_step(SlotCmdErase, -1, -1, 1'b1, CmdResultOk, 1'b0, SlotEmpty, 0, 1'b1, "ERASE");
    swap_step(SlotCmdLoad, -1, -1, 1'b1, CmdResultOk, 1'b0, SlotLoading, 0, 1'b0, "LOAD");
    swap_step(SlotCmdVerify, -1, -1, 1'b1, CmdResultOk, 1'b0, SlotLoading, 0, 1'b0, "VERIFY");
    swap_step(SlotCmdVerify, -1, -1, 1'b0, CmdResultOk, 1'b0, SlotLoading, 0, 1'b0,
              "VERIFY repeated");
    swap_step(SlotCmdActivate, -1, -1, 1'b1, CmdResultRefused, 1'b0, SlotLoading, 0, 1'b0,
              "ACTIVATE while the repeated VERIFY runs");
    swap_step(SlotCmdActivate, s, -1, 1'b0, CmdResultOk, 1'b1, SlotValid, 1, 1'b0,
              "ACTIVATE with a dispatch in its cycle");
    for (int r = 2; r <= RobDepth; r++) begin
      swap_step(SlotCmdNone, s, -1, 1'b0, CmdResultOk, 1'b1, SlotValid, r, 1'b0,
                $sformatf("dispatch %0d", r));
    end
    swap_step(SlotCmdRetire, s, -1, 1'b0, CmdResultOk, 1'b0, SlotRetiring, RobDepth, 1'b0,
              "RETIRE with a dispatch in its cycle");
    swap_step(SlotCmdRetire, -1, -1, 1'b0, CmdResultRefused, 1'b0, SlotRetiring, RobDepth, 1'b0,
              "RETIRE of a RETIRING slot");
    swap_step(SlotCmdLoad, -1, -1, 1'b0, CmdResultRefused, 1'b0, SlotRetiring, RobDepth, 1'b0,
              "LOAD of a RETIRING slot");
    swap_step(SlotCmdVerify, -1, -1, 1'b0, CmdResultRefused, 1'b0, SlotRetiring, RobDepth, 1'b0,
              "VERIFY of a RETIRING slot");
    swap_step(SlotCmdActivate, -1, -1, 1'b0, CmdResultRefused, 1'b0, SlotRetiring, RobDepth, 1'b0,
              "ACTIVATE of a RETIRING slot");
    swap_step(SlotCmdErase, -1, s, 1'b0, CmdResultOk, 1'b0, SlotRetiring, RobDepth - 1, 1'b0,
              "ERASE with a release in its cycle");
    for (int r = RobDepth - 2; r >= 1; r--) begin
      swap_step(SlotCmdNone, -1, s, 1'b0, CmdResultOk, 1'b0, SlotRetiring, r, 1'b0,
                $sformatf("release to %0d", r));
    end
    swap_step(SlotCmdNone, -1, s, 1'b0, CmdResultOk, 1'b0, SlotEmpty, 0, 1'b1, "last release");
    swap_step(SlotCmdLoad, -1, -1, 1'b1, CmdResultOk, 1'b0, SlotLoading, 0, 1'b0, "LOAD again");
    swap_step(SlotCmdErase, -1, -1, 1'b0, CmdResultOk, 1'b0, SlotEmpty, 0, 1'b1, "ERASE again");
  endfunction

  int unsigned n_swap;

  task automatic run_hot_swap(int img);
    script_refs = 1'b1;
    swap_steps();
    foreach (swap[i]) begin
      int unsigned waited = 0;
      if (swap[i].op != SlotCmdNone) begin
        script_valid = 1'b1;
        script_op    = swap[i].op;
        script_slot  = SwapSlot;
        script_image = (swap[i].op == SlotCmdLoad) ? img : -1;
      end
      script_acq = swap[i].acq;
      script_rel = swap[i].rel;
      run(1);

      if (swap[i].op != SlotCmdNone) begin
        check(slot_cmd_rsp_valid && slot_cmd_rsp == swap[i].rsp, $sformatf(
              "hot swap, %s: response %s, expected %s", swap[i].what, slot_cmd_rsp.name(),
              swap[i].rsp.name()));
      end
      if (swap[i].acq >= 0) begin
        check(script_acq_taken == swap[i].acq_ok, $sformatf(
              "hot swap, %s: dispatch %0s", swap[i].what, script_acq_taken ? "taken" : "refused"));
      end
      check(slot_info[SwapSlot].state == swap[i].state, $sformatf(
            "hot swap, %s: state %s, expected %s", swap[i].what, slot_info[SwapSlot].state.name(),
            swap[i].state.name()));
      check(int'(slot_refs[SwapSlot]) == swap[i].refs, $sformatf(
            "hot swap, %s: %0d references, expected %0d", swap[i].what, slot_refs[SwapSlot],
            swap[i].refs));
      check(evt_slot_empty == swap[i].empty, {"hot swap, ", swap[i].what, ": SLOT_EMPTY event"});
      if (swap[i].state == SlotValid) begin
        check(int'(slot_info[SwapSlot].max_samples) == image[img].max_samples,
              {"hot swap, ", swap[i].what, ": sample limit"});
      end

      if (swap[i].wait_engine) begin
        do begin
          run(1);
          waited++;
        end while (m_eng_busy && waited < 20000);
        check(!m_eng_busy, {"hot swap, ", swap[i].what, ": engine still busy"});
        check(slot_load_result[SwapSlot] != LoadResultRunning &&
              (swap[i].op == SlotCmdErase || slot_load_result[SwapSlot] == LoadResultOk),
              {"hot swap, ", swap[i].what, ": did not end OK"});
      end
      n_swap++;
    end
    script_refs = 1'b0;
  endtask

  // A packed map of 3 channels over 1,707 steps is 5,121 bytes, so its last byte
  // starts a word of its own at either array size
  function automatic void directed_cases();
    longint     steps = (longint'(Cfg.MaxSamples) + 2) / 3;
    longint     packed_bytes = 3 * steps;
    longint     last_word = (packed_bytes - 1) / Dim * Dim;
    longint     wide = Dim * steps;
    longint     strided = Dim * ((steps + 1) / 2);
    longint     depthwise = Dim * ((steps <= Cfg.AccDepth) ? steps : 2 * Cfg.AccDepth);
    longint     short_steps = (steps + 5) / 6;
    longint     short_in = align_up(3 * short_steps);
    longint     short_wide = Dim * short_steps;
    longint     short_dw = Dim * ((short_steps <= Cfg.AccDepth) ? short_steps : 2 * Cfg.AccDepth);
    cgn_layer_t rec;

    // output and input
    rec          = plain_layer(OpConv, 3, Dim, 1, 1'b0);
    rec.in_base  = 0;
    rec.out_base = 20'(last_word);
    add_case(directed_image(rec, 0, 0, 0, -1, -1), LoadResultProgram,
             "output one byte into input");
    rec.out_base = 0;
    rec.in_base  = 20'(wide);
    add_case(directed_image(rec, 0, 0, 0, -1, -1), LoadResultOk, "output ending at input");

    // Layer 0 input and the final output are not checked
    add_case(directed_image(rec, wide, 0, 0, -1, -1), LoadResultOk,
             "layer 0 input and final output on other regions");

    // output and residual, both whole words
    rec          = plain_layer(OpConv, 3, Dim, 2, 1'b1);
    rec.res_base = 0;
    rec.out_base = 20'(strided - Dim);
    rec.in_base  = 20'(2 * strided);
    add_case(directed_image(rec, 0, 0, 0, -1, -1), LoadResultProgram,
             "output one word into residual");
    rec.out_base = 20'(strided);
    add_case(directed_image(rec, 0, 0, 0, -1, -1), LoadResultOk,
             "output starting at residual end");
    rec.out_base = 0;
    rec.res_base = 20'(strided);
    add_case(directed_image(rec, 0, 0, 0, -1, -1), LoadResultOk,
             "output ending at residual");
    rec.in_base = 20'(strided);
    add_case(directed_image(rec, 0, 0, 0, -1, -1), LoadResultOk, "residual on the input");

    // output and depthwise
    rec          = plain_layer(OpDwpw, 3, 3, 1, 1'b0);
    rec.out_base = 0;
    rec.dw_base  = 20'(last_word);
    rec.in_base  = 20'(align_up(packed_bytes) + depthwise);
    add_case(directed_image(rec, 0, 0, 0, -1, -1), LoadResultProgram,
             "depthwise one byte into output");
    rec.dw_base  = 0;
    rec.out_base = 20'(depthwise);
    rec.in_base  = 20'(depthwise + align_up(packed_bytes));
    add_case(directed_image(rec, 0, 0, 0, -1, -1), LoadResultOk,
             "depthwise ending at output");

    // depthwise and input
    rec.in_base  = 0;
    rec.dw_base  = 20'(last_word);
    rec.out_base = 20'(align_up(packed_bytes) + depthwise);
    add_case(directed_image(rec, 0, 0, 0, -1, -1), LoadResultProgram,
             "input one byte into depthwise");
    rec.dw_base  = 0;
    rec.in_base  = 20'(depthwise);
    rec.out_base = 20'(depthwise + align_up(packed_bytes));
    add_case(directed_image(rec, 0, 0, 0, -1, -1), LoadResultOk,
             "depthwise ending at input");

    // reserved bits, the layout above being legal
    add_case(directed_image(rec, 0, 0, 0, -1, 202), LoadResultProgram, "record bit 202 set");
    add_case(directed_image(rec, 0, 0, 0, -1, 255), LoadResultProgram, "record bit 255 set");
    add_case(directed_image(rec, 0, 0, 0, 40, -1), LoadResultProgram,
             "weight_addr bit 40 set");
    add_case(directed_image(rec, 0, 0, 0, 63, -1), LoadResultProgram,
             "weight_addr bit 63 set");

    // a broken rule and a CRC that differs
    add_case(directed_image(rec, 0, 0, 16, -1, -1), LoadResultCrc, "weight CRC differs");
    add_case(directed_image(rec, 0, 0, 15, -1, 230), LoadResultProgram,
             "reserved bit and program CRC");
    add_case(directed_image(rec, 0, 0, 16, 50, -1), LoadResultProgram,
             "weight_addr bit 50 and weight CRC");
    rec.dw_base = 20'(depthwise - Dim);
    add_case(directed_image(rec, 0, 0, 16, -1, -1), LoadResultProgram,
             "overlap and weight CRC");

    // depthwise and residual, both whole words
    rec          = plain_layer(OpDwpw, 3, Dim, 1, 1'b1);
    rec.in_base  = 0;
    rec.res_base = 20'(short_in);
    rec.dw_base  = 20'(short_in + short_wide - Dim);
    rec.out_base = 20'(short_in + short_wide + short_dw);
    add_case(short_image(rec, short_in), LoadResultProgram, "depthwise one word into residual end");
    rec.dw_base = 20'(short_in + short_wide);
    add_case(short_image(rec, short_in), LoadResultOk, "depthwise starting at residual end");
    rec.dw_base  = 20'(short_in);
    rec.res_base = 20'(short_in + short_dw - Dim);
    add_case(short_image(rec, short_in), LoadResultProgram, "residual one word into depthwise end");
    rec.res_base = 20'(short_in + short_dw);
    add_case(short_image(rec, short_in), LoadResultOk, "residual starting at depthwise end");

    // The residual region is not checked with residual clear
    rec.residual = 1'b0;
    rec.res_base = 20'(short_in + short_dw - Dim);
    add_case(short_image(rec, short_in), LoadResultOk, "overlap with residual clear");

    deep_img = deep_image();
    add_case(deep_img, LoadResultOk, "MaxLayers layers at stride 6");

    weight_bound_cases();
  endfunction

  // Layer 2 has cout = ArrayDim + 1, two output groups. With cin = 3A/8 a row group
  // holds P = 2 taps, so a kernel of 5 takes 3 row groups at dilation 1, where
  // ceil(k x cin / A) would give 2, and 5 at dilation 2.
  function automatic void weight_bound_cases();
    int     wide = Dim + 1;
    int     narrow = 3 * Dim / 8;
    int     kernel[3] = '{3, 5, 5};
    int     dilation[3] = '{2, 1, 2};
    int     cin[3] = '{wide, narrow, narrow};
    string  name[3] = '{"cin >= A", "cin < A at dilation 1", "cin < A at dilation 2"};
    longint tiles;
    longint size;

    // parameter block at the end of the image
    tiles = tile_bytes(wide, wide, 1, 1);
    size  = ((tiles > ParamBytes) ? tiles : ParamBytes) + 64;
    add_case(bound_image(wide, wide, 1, 1, size - ParamBytes, 0, size), LoadResultOk,
             "parameter block ending at the image end");
    add_case(bound_image(wide, wide, 1, 1, size - ParamBytes + 32, 0, size), LoadResultProgram,
             "parameter block one beat past the image end");

    // tiles at the end of the image, for each kind of row group
    for (int c = 0; c < 3; c++) begin
      tiles = tile_bytes(cin[c], wide, kernel[c], dilation[c]);
      size  = ((tiles > ParamBytes) ? tiles : ParamBytes) + 64;
      add_case(bound_image(cin[c], wide, kernel[c], dilation[c], 0, size - tiles, size),
               LoadResultOk, $sformatf("tiles ending at the image end, %s", name[c]));
      add_case(bound_image(cin[c], wide, kernel[c], dilation[c], 0, size - tiles + 32, size),
               LoadResultProgram, $sformatf("tiles one beat past the image end, %s", name[c]));
    end

    // offsets a beat inside the bounds, then off the beat grid
    tiles = tile_bytes(wide, wide, 3, 2);
    size  = ((tiles > ParamBytes) ? tiles : ParamBytes) + 64;
    add_case(bound_image(wide, wide, 3, 2, 32, size - tiles - 32, size), LoadResultOk,
             "offsets a beat inside the image");
    add_case(bound_image(wide, wide, 3, 2, 33, size - tiles - 32, size), LoadResultProgram,
             "param_off 1 byte off the beat grid");
    add_case(bound_image(wide, wide, 3, 2, 48, size - tiles - 32, size), LoadResultProgram,
             "param_off 16 bytes off the beat grid");
    add_case(bound_image(wide, wide, 3, 2, 32, size - tiles - 31, size), LoadResultProgram,
             "tile_off 1 byte off the beat grid");
    add_case(bound_image(wide, wide, 3, 2, 32, size - tiles - 16, size), LoadResultProgram,
             "tile_off 16 bytes off the beat grid");

    // image end against the 40-bit address space
    add_case(bound_image(wide, wide, 3, 2, 0, 0, size, AddrLimit - size), LoadResultOk,
             "image ending at 2^40");
    add_case(bound_image(wide, wide, 3, 2, 0, 0, size, AddrLimit - size + 32), LoadResultProgram,
             "image ending one beat past 2^40");
    add_case(bound_image(wide, wide, 3, 2, 0, 0, size, AddrLimit / 2 - size + 32), LoadResultOk,
             "image ending one beat past 2^39");

    // Last, because a block that missed the rule would read all 4 GiB
    size = (64'd1 << 32) - 32;
    add_case(bound_image(wide, wide, 3, 2, 0, 0, size, AddrLimit - size + 32), LoadResultProgram,
             "image of 4 GiB less a beat ending one beat past 2^40");
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on WIDTHEXPAND */

  initial begin
    passed      = 0;
    failed      = 0;
    cycle       = 0;
    quiet       = 1'b0;
    hold_req    = 1'b0;
    force_cmd   = 1'b0;
    script_valid = 1'b0;
    script_slot  = 0;
    script_refs  = 1'b0;
    script_acq   = -1;
    script_rel   = -1;
    n_swap       = 0;
    n_both      = 0;
    n_verified  = 0;
    n_directed  = 0;
    image_next  = 64'h10_0000_0000;
    weight_next = 64'h40_0000_0000;
    for (int i = 0; i < 8; i++) n_result[i] = 0;
    for (int i = 0; i < 4; i++) n_cmd[i] = 0;
    for (int i = 0; i < 5; i++) n_done_kind[i] = 0;
    n_empty      = 0;
    n_prog_reads = 0;
    n_qual_reads = 0;
    n_aborts     = 0;
    n_late_reads = 0;
    for (int v = 0; v < 2; v++) begin
      for (int p = 0; p < 5; p++) n_phase[v][p] = 0;
    end

    apply_reset();
    run(RunCycles / 2);

    // reset in the middle of traffic, then a command in the first cycle
    apply_reset();
    run(RunCycles / 2);

    // drain: release every reference and let the engine finish
    quiet = 1'b1;
    run(2000);

    directed_cases();
    run_cases();
    run_aborts(abort_image());
    run_hot_swap(deep_img);

    $display("results: ok %0d bus %0d crc %0d program %0d aborted %0d", n_result[LoadResultOk],
             n_result[LoadResultBus], n_result[LoadResultCrc], n_result[LoadResultProgram],
             n_result[LoadResultAborted]);
    $display("commands: ok %0d refused %0d busy %0d range %0d, empty events %0d", n_cmd[0],
             n_cmd[1], n_cmd[2], n_cmd[3], n_empty);
    $display("reads: program %0d quality %0d", n_prog_reads, n_qual_reads);
    $display("verifies passed: %0d", n_verified);
    $display("verifies with a broken rule and a CRC that differs: %0d, directed cases: %0d", n_both,
             n_directed);
    $display("erased runs: %0d, load reads after the ERASE: %0d", n_aborts, n_late_reads);
    $display("hot swap steps: %0d", n_swap);
    for (int v = 0; v < 2; v++) begin
      $display("%s erased at start %0d, issue %0d, data %0d, flush %0d, done %0d",
               (v != 0) ? "VERIFY" : "LOAD", n_phase[v][PhaseStart], n_phase[v][PhaseIssue],
               n_phase[v][PhaseData], n_phase[v][PhaseFlush], n_phase[v][PhaseDone]);
    end
    check(
      n_result[LoadResultOk] > 20 && n_result[LoadResultCrc] > 0 && n_result[LoadResultProgram] > 0 &&
          n_result[LoadResultBus] > 0 && n_result[LoadResultAborted] > 0,
      "result coverage");
    check(n_cmd[CmdResultBusy] > 0 && n_cmd[CmdResultRange] > 0 && n_empty > 0, "command coverage");
    check(n_both > 0 && n_directed == 42, "VERIFY rule coverage");
    check(n_swap == 2 * RobDepth + 12, "hot swap steps");
    $display("SLOT_DONE cycles checked: LOAD %0d, VERIFY %0d, VERIFY without reads %0d", n_done_kind[0],
             n_done_kind[1], n_done_kind[2]);
    $display("SLOT_DONE cycles checked: aborted with reads %0d, aborted without reads %0d",
             n_done_kind[3], n_done_kind[4]);
    for (int i = 0; i < 5; i++) begin
      check(n_done_kind[i] != 0, $sformatf("SLOT_DONE cycle kind %0d covered", i));
    end
    check(n_prog_reads > 100 && n_qual_reads > 100, "read coverage");
    for (int s = 0; s < NumSlots; s++) check(m_refs[s] == 0 && !m_eng_busy, "drained");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_cgn_mtab failed");
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "tb_cgn_mtab watchdog expired");
  end

endmodule
