// =============================================================================
// tb_cgn_requant_ref.svh
// Rounding and saturation of the reference requantizer
// =============================================================================

// Round half away from zero, then shift right by k
function automatic longint rhaz(longint p, int k);
  longint half;
  if (k == 0) begin
    return p;
  end
  half = longint'(1) << (k - 1);
  if (p >= 0) begin
    return (p + half) >>> k;
  end
  return -((-p + half) >>> k);
endfunction

function automatic longint clamp(longint value, longint low, longint high);
  if (value < low) begin
    return low;
  end else if (value > high) begin
    return high;
  end
  return value;
endfunction

// Rail and zero-shift flags of one result
localparam int CaseHigh = 0;
localparam int CaseLow = 1;
localparam int CaseZeroShift = 2;
localparam int CaseZeroShiftSat = 3;
localparam int CaseBits = 4;

function automatic logic [CaseBits-1:0] rail_case(longint q, int shift, bit wide);
  logic   [CaseBits-1:0] flags;
  longint                high;
  longint                low;
  high                    = wide ? 32767 : 127;
  low                     = wide ? -32768 : -128;
  flags                   = '0;
  flags[CaseHigh]         = (q > high);
  flags[CaseLow]          = (q < low);
  flags[CaseZeroShift]    = (shift == 0) && (q <= high) && (q >= low);
  flags[CaseZeroShiftSat] = (shift == 0) && ((q > high) || (q < low));
  return flags;
endfunction
