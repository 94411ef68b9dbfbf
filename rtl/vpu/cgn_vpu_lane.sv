// =============================================================================
// cgn_vpu_lane.sv
// One requantization lane, bias to residual add
// =============================================================================

module cgn_vpu_lane
  import cgn_pkg::*;
#(
  parameter bit StageParams = 1'b1
) (
  input  logic               clk_i,
  input  logic signed [31:0] acc_i,
  input  logic signed [31:0] bias_i,
  input  logic        [15:0] mult_i,
  input  logic        [ 5:0] shift_i,
  input  logic               relu_i,
  input  logic               table_en_i,
  output logic        [ 4:0] table_addr_o,
  input  logic        [63:0] table_word_i,
  input  logic               residual_i,
  input  logic signed [ 7:0] res_i,
  output logic signed [ 7:0] value_o,
  output logic signed [15:0] logit_o
);

  localparam int unsigned WideWidth = 52;
  localparam int unsigned ProductWidth = 49;
  localparam int unsigned ShiftCap = 50;
  localparam int unsigned KWidth = 6;
  localparam int unsigned Digits = 9;

  // Every Booth row is added with its sign bit inverted, which is worth
  // 2^33 too much per row, so the sum starts at minus those nine weights
  localparam logic [ProductWidth-1:0] SignFix = ProductWidth'(-(
      (64'd1 << 33) + (64'd1 << 35) + (64'd1 << 37) + (64'd1 << 39) + (64'd1 << 41)
    + (64'd1 << 43) + (64'd1 << 45) + (64'd1 << 47) + (64'd1 << 49)));

  typedef logic signed [WideWidth-1:0] wide_t;

  // Shifts of ShiftCap or more give zero for any 49-bit product, so the shift
  // is clamped to keep the rounding constant inside the adder width.
  function automatic logic [KWidth-1:0] clamp_shift(logic [5:0] shift);
    return (shift > KWidth'(ShiftCap)) ? KWidth'(ShiftCap) : shift;
  endfunction

  // Half for a positive product, half minus one for a negative one, so a
  // floor shift rounds half away from zero.
  function automatic wide_t round_const(logic [KWidth-1:0] k, logic negative);
    wide_t half;
    if (k == '0) begin
      return '0;
    end
    half = wide_t'(1) <<< (k - 1'b1);
    return negative ? half - 1 : half;
  endfunction

  // Radix-4 Booth product of a signed sum and an unsigned multiplier, written
  // out because it maps onto fewer cells than the flow's product operator
  function automatic logic signed [ProductWidth-1:0] booth_product(logic signed [32:0] a,
                                                                  logic        [15:0] b);
    logic [            18:0] bits;
    logic [ProductWidth-1:0] sum;
    logic                    neg_prev;

    bits     = {2'b00, b, 1'b0};
    sum      = SignFix;
    neg_prev = 1'b0;
    for (int digit = 0; digit < Digits; digit++) begin
      logic [ 2:0] triplet;
      logic        one;
      logic        two;
      logic        neg;
      logic [33:0] magnitude;
      logic [33:0] row;
      logic [35:0] term;

      triplet   = bits[2*digit+:3];
      one       = triplet[0] ^ triplet[1];
      two       = (triplet[2] & ~triplet[1] & ~triplet[0]) | (~triplet[2] & triplet[1] & triplet[0]);
      neg       = triplet[2];
      magnitude = one ? {a[32], a} : (two ? {a, 1'b0} : '0);
      row       = neg ? ~magnitude : magnitude;

      // The +1 of a negated row rides in the two free bits below the next row
      term = {~row[33], row[32:0], 1'b0, neg_prev};
      if (digit == 0) begin
        sum = sum + ProductWidth'(term >> 2);
      end else begin
        sum = sum + (ProductWidth'(term) << (2 * digit - 2));
      end
      neg_prev = neg;
    end
    return sum + (ProductWidth'(neg_prev) << (2 * (Digits - 1)));
  endfunction

  function automatic logic signed [7:0] sat8(wide_t value);
    if (value > 127) begin
      return 8'sd127;
    end else if (value < -128) begin
      return -8'sd128;
    end
    return value[7:0];
  endfunction

  function automatic logic signed [15:0] sat16(wide_t value);
    if (value > 32767) begin
      return 16'sh7fff;
    end else if (value < -32768) begin
      return 16'sh8000;
    end
    return value[15:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Bias
  // ---------------------------------------------------------------------------
  logic signed [32:0] biased_q;

  always_ff @(posedge clk_i) begin
    biased_q <= 33'(acc_i) + 33'(bias_i);
  end

  // ---------------------------------------------------------------------------
  // Multiplier and shift alignment
  // ---------------------------------------------------------------------------
  logic [      15:0] mult;
  logic [KWidth-1:0] k2;
  logic [KWidth-1:0] k3;

  if (StageParams) begin : g_staged
    logic [      15:0] mult1_q;
    logic [KWidth-1:0] k1_q;
    logic [KWidth-1:0] k2_q;
    logic [KWidth-1:0] k3_q;

    always_ff @(posedge clk_i) begin
      mult1_q <= mult_i;
      k1_q    <= clamp_shift(shift_i);
      k2_q    <= k1_q;
      k3_q    <= k2_q;
    end

    assign mult = mult1_q;
    assign k2   = k2_q;
    assign k3   = k3_q;
  end else begin : g_held
    // The parameters are held for a whole command and change only while the
    // pipeline is empty, so every stage reads them directly
    assign mult = mult_i;
    assign k2   = clamp_shift(shift_i);
    assign k3   = k2;
  end

  // ---------------------------------------------------------------------------
  // Multiply
  // ---------------------------------------------------------------------------
  logic signed [ProductWidth-1:0] product_q;
  logic                           negative2_q;

  always_ff @(posedge clk_i) begin
    product_q   <= booth_product(biased_q, mult);
    negative2_q <= biased_q[32];
  end

  // ---------------------------------------------------------------------------
  // Rounding constant
  // ---------------------------------------------------------------------------
  wide_t rounded_q;

  always_ff @(posedge clk_i) begin
    rounded_q <= wide_t'(product_q) + round_const(k2, negative2_q);
  end

  // ---------------------------------------------------------------------------
  // Shift, saturate and activation
  // ---------------------------------------------------------------------------
  logic signed [ 7:0] sat_q;
  logic        [ 2:0] byte_q;
  logic signed [15:0] logit4_q;
  logic signed [ 7:0] act_q;
  logic signed [15:0] logit5_q;
  wide_t              shifted;
  logic signed [ 7:0] sat_value;
  logic signed [ 7:0] relu_value;
  logic        [ 7:0] entry;
  logic        [ 7:0] looked_up;
  logic signed [ 8:0] res_sum;

  assign shifted      = rounded_q >>> k3;
  assign sat_value    = sat8(shifted);
  assign relu_value   = (relu_i && sat_value[7]) ? 8'sd0 : sat_value;
  assign entry        = {!relu_value[7], relu_value[6:0]};

  // The table RAM sits outside the lane and returns the word of eight entries
  // that holds the entry one cycle later
  assign table_addr_o = entry[7:3];

  always_ff @(posedge clk_i) begin
    sat_q    <= relu_value;
    byte_q   <= entry[2:0];
    logit4_q <= sat16(shifted);
  end

  assign looked_up = table_word_i[8*byte_q+:8];

  always_ff @(posedge clk_i) begin
    act_q    <= table_en_i ? looked_up : sat_q;
    logit5_q <= logit4_q;
  end

  assign res_sum = 9'(act_q) + 9'(res_i);

  always_ff @(posedge clk_i) begin
    value_o <= residual_i ? sat8(wide_t'(res_sum)) : act_q;
    logit_o <= logit5_q;
  end

endmodule
