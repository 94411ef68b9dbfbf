==================================
Caragana-NPU Design Review Record
==================================

1 Scope
=======

The architecture was reviewed before design work by reviewers who had no part in it. They worked concrete cases
through it and recomputed its budgets. A second review of the plan added the cases of section 3. Each case below
held for the plan as first written, and the architecture was changed as stated.

2 First Review
==============

The cases of the first review are given in the following table.

===  ==========================================================  ========  ===========================================================  ==========================================
#    Failing case                                                Severity  Fix                                                          Covered by
===  ==========================================================  ========  ===========================================================  ==========================================
1    A 5,120-sample chunk holds 10,240 raw bytes, more than half  High      The staging area holds 10 KiB raw areas and a separate       ``random`` top-level test with
     of a 16 KiB staging area, so the next chunk's samples                 6 KiB INT8 area. VERIFY checks program regions against the   back-to-back 5,120-sample chunks
     overwrite the INT8 input of the chunk about to run.                   whole staging area.
2    A chunk on a new slot cannot reach the array within 2,000   High      The target counts to dispatch: slot reference taken and      ``slot_swap`` top-level test
     cycles of ACTIVATE, since normalization alone takes about             first sample read issued, for a chunk posted after the
     26,000 cycles and other chunks are ahead of it.                       ACTIVATE while the array runs another slot.
3    A queue merge needs a log-add and a re-sort in one cycle,   High      A survivor's extension is folded into its child's            Beam unit test (cycles per frame at W = 1,
     about 3.4 ns against 2.5 ns. Stalling instead costs up to             same-prefix candidate in the generator, feed-forward. The    8, 32; narrow-hash build), queue proof
     31 cycles per frame, above 5W + 8 at W = 32.                          queue loop is insert-only and merges only on a hash
                                                                           collision, with a stall.
4    SLVERR on completion k while k + 1 and k + 2 are in         High      Completion writes go one at a time in ring order. An error   ``cpl_error`` top-level test
     flight: later completions are delivered, k is lost or                 halts the command unit with the index latched, and a 0 to 1
     written twice, and references of halted chunks leak so                write of ENABLE retries the same completion. References are
     RETIRE never finishes.                                                released at the write's response.
5    Reset in mid-traffic while the DRAM model is not reset:     High      rst_ni is also the reset of both AXI links, and the          ``reset`` top-level test
     owed W and R beats of old bursts land on new transfers.               testbench resets its DRAM and register models with the
                                                                           block. ENABLE and IDLE give software a clean point first.
6    A 1-sample chunk, or one in which half the samples are      High      The scale uses max(MAD, MAD floor), the floor a register     ``mad_floor`` top-level test, ``sig``
     equal, has MAD 0 and an undefined reciprocal.                         that defaults to 1. Floor hits are counted.                  unit test
7    A 2,600-sample chunk gives 8-step passes, and the shadow    High      A pass starts only when its tile is completely in the        ``mxu`` unit test (passes of 1 to 8 steps),
     weights swap after 8 of 64 rows, mixing two tiles.                    shadow, and the tile buffer streams only complete tiles.     ``random`` top-level test
                                                                           Output lengths are split into near-equal time blocks.
8    At width 1 with blank 0.34, A 0.30 and C 0.36 after "A",    Medium    Width 1 is prefix beam search of width 1. It equals greedy   Beam unit test (peaked chunks against
     greedy gives "AC" and prefix beam search keeps "A", so a              decoding on chunks whose every frame has a class of          greedy, random chunks against the model),
     test of width 1 against greedy would fail.                            probability 0.9 or more, and the test uses such chunks.      model self-test
9    Without overlap of the next layer's depthwise, every DWPW   Medium    The sequencer overlaps the next layer's depthwise with the   ``perf`` top-level test (busy percentage and
     layer waits about 6,600 cycles and the array is 77.9                  current layer's last block, and reports pointwise wait       DW_WAIT)
     percent busy.                                                         cycles.
10   The budget per new frame with chunk overlap was not         Medium    Budget restated per new frame with a 583-sample overlap,     ``perf`` top-level test (cycles per frame)
     stated, and the first estimate left 2.7 percent headroom.             about 8 percent margin once case 9 is fixed.
===  ==========================================================  ========  ===========================================================  ==========================================

3 Second Review
===============

The cases of the second review are given in the following table.

===  ==========================================================  ========  ===========================================================  ==========================================
#    Failing case                                                Severity  Fix                                                          Covered by
===  ==========================================================  ========  ===========================================================  ==========================================
11   A folded candidate kept the back-pointer of the same-       High      The merged candidate takes the parent and class of the       Beam unit test (directed fold case),
     prefix side, so a base first emitted in frame 10 by the               larger of its two contributions. Both spell the same prefix,  model self-test
     extension was traced to frame 0, with the move bit and                so the bases do not change.
     quality taken from the wrong frame.
12   With one raw staging area, the first sample read of a       High      Each chunk in flight owns a raw sample area (RawAreas = 16   ``slot_swap`` top-level test
     chunk dispatched after ACTIVATE waits for the chunks                  in the default configuration) and its sample read is issued
     ahead of it, over 150,000 cycles against 2,000.                       when it is dispatched.
13   VERIFY after a LOAD that failed on the quality table        High      VERIFY is accepted only after a LOAD that ended OK, and it   ``slot_cmds`` top-level test
     passes, because its CRC covered only program and weights,             clears the verified mark when it starts. The program CRC
     and the slot goes VALID with a bad table. A repeated                  also covers the quality table.
     VERIFY left the old verified mark during the check.
===  ==========================================================  ========  ===========================================================  ==========================================
