// =============================================================================
// cgn_beam_pkg.sv
// Decoder lane types, constants and arithmetic helpers
// =============================================================================

package cgn_beam_pkg;

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  // Q5.13 log-probabilities, widened from the Q5.10 logits, and Q5.16 search state
  localparam int unsigned LogpWidth = cgn_pkg::LogProbWidth;
  localparam int unsigned LogitShift = 3;
  localparam int unsigned ScoreWidth = 22;
  localparam int unsigned ScoreShift = 3;
  localparam int unsigned LogpFraction = 13;
  localparam int unsigned ScoreFraction = 16;
  localparam int unsigned LogpTableEntries = 256;
  localparam int unsigned ScoreTableEntries = 384;
  localparam int unsigned HashMaxWidth = 48;
  localparam int unsigned RankWidth = 5;
  localparam int unsigned ClassWidth = 3;
  localparam int unsigned BpWordWidth = 256;
  localparam int unsigned BpEntryWidth = 8;

  typedef logic signed [LogpWidth-1:0] logp_t;
  typedef logic signed [ScoreWidth-1:0] score_t;
  typedef logic [HashMaxWidth-1:0] hash_t;
  typedef logic [RankWidth-1:0] rank_t;
  typedef logic [ClassWidth-1:0] class_t;

  localparam logp_t LogZero = logp_t'(-262144);
  localparam logp_t LogMax = logp_t'(262143);

  // ln of the class count, the largest log-softmax normalizer
  localparam logp_t LogClasses =
      logp_t'($rtoi($ln(real'(cgn_pkg::NumClasses)) * real'(2 ** LogpFraction) + 0.5));

  localparam score_t ScoreZero = score_t'(-2097152);
  localparam score_t ScoreOne = score_t'(0);
  localparam score_t ScoreMax = score_t'(2097151);

  // Feedback of the primitive x^48 + x^47 + x^21 + x^20 + 1. The start value is not all
  // ones, because from all ones a prefix with a leading T collides with the same prefix
  // without it once 24 bases have been shifted in.
  localparam hash_t HashPoly = 48'h8000_0030_0001;
  localparam hash_t HashInit = 48'h9E37_79B9_7F4A;

  // ---------------------------------------------------------------------------
  // Queue entry and survivor
  // ---------------------------------------------------------------------------
  typedef struct packed {
    hash_t  hash;
    hash_t  parent_hash;
    class_t last;
    score_t pb;
    score_t pnb;
    score_t score;
    rank_t  parent;
    class_t emit;
  } cgn_beam_entry_t;

  // ---------------------------------------------------------------------------
  // Arithmetic
  // ---------------------------------------------------------------------------
  typedef logic signed [LogpWidth+1:0] logp_wide_t;

  localparam logp_wide_t WideMin = logp_wide_t'(-262144);
  localparam logp_wide_t WideMax = logp_wide_t'(262143);

  function automatic logp_t sat_logp(logp_wide_t value);
    if (value < WideMin) begin
      return LogZero;
    end
    if (value > WideMax) begin
      return LogMax;
    end
    return value[LogpWidth-1:0];
  endfunction

  typedef logic signed [ScoreWidth+1:0] score_wide_t;

  localparam score_wide_t ScoreWideMin = score_wide_t'(-2097152);
  localparam score_wide_t ScoreWideMax = score_wide_t'(2097151);

  function automatic score_t sat_score(score_wide_t value);
    if (value < ScoreWideMin) begin
      return ScoreZero;
    end
    if (value > ScoreWideMax) begin
      return ScoreMax;
    end
    return value[ScoreWidth-1:0];
  endfunction

  function automatic score_t add_score(score_t value, logp_t logprob);
    if (value == ScoreZero || logprob == LogZero) begin
      return ScoreZero;
    end
    return sat_score(score_wide_t'(value) + (score_wide_t'(logprob) <<< ScoreShift));
  endfunction

  function automatic score_t renorm_score(score_t value, score_t best);
    if (value == ScoreZero) begin
      return ScoreZero;
    end
    return sat_score(score_wide_t'(value) - score_wide_t'(best));
  endfunction

  // Two CRC steps over the bits of class - 1, high bit first
  function automatic hash_t hash_extend(hash_t hash, class_t base, int unsigned width);
    hash_t       mask;
    hash_t       next;
    logic  [1:0] symbol;
    logic        feedback;
    mask   = hash_t'((64'd1 << width) - 64'd1);
    next   = hash & mask;
    symbol = 2'(base - 3'd1);
    for (int b = 1; b >= 0; b--) begin
      feedback = next[width-1] ^ symbol[b];
      next     = (next << 1) & mask;
      if (feedback) begin
        next = next ^ (HashPoly & mask);
      end
    end
    return next;
  endfunction

  function automatic hash_t hash_empty(int unsigned width);
    return HashInit & hash_t'((64'd1 << width) - 64'd1);
  endfunction

endpackage
