Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second time later on the same terms. Each
row is a failing case they showed, its severity, what was done about it, and
the test or run that covers it. Test names are those of
``dv/tb/*/tests.list``, and assertion names are those of the bound checkers
in ``dv/sva``. Rows 10 to 12 come from the second review, rows 13 and
14 from the review of the lane steering, which moves every band's decoded
words onto the lowest lanes, rows S1 to S5 from the review of the soft
output stream, rows A1 to A3 from the review of the adaptive
coefficient, rows D1 to D4 from the review of the three-dimensional
code, and rows E1 to E3 from the review of the sixteen-by-sixteen tile. The
last four reviews were made on the plan before any of the feature's RTL was
written.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - A word is skipped while the lane's emit sits under the gated clock.
       Emit's frozen registers write the previous word's values into it, or
       the write is masked and its D is never updated, so a frame can be
       reported converged with a row of D that is not y.
     - data corruption, false convergence
     - Skipped words are written by an ungated skip path from the band-delay
       FIFO (D = y, V from alpha and beta, changed flag). The lane gates
       cover only the decoder.
     - eng_skip_sign_m2, eng_skip_sign_m8, top_skip_small_alpha;
       a_write_once and a_half_complete in the engine checker
   * - 2
     - Peterson's singular cases: t = 2 with S1 = 0 and S3 nonzero (errors at
       126, 125, 119), t = 3 with S1 = S3 = 0 and S5 nonzero, and S1^3 = S3
       with S5 not S1^5 give a locator that always succeeds.
     - data corruption
     - A locator is accepted only with degree at most t, exactly that many
       distinct roots in unshortened positions, and consistent syndromes.
     - alg_singular, alg_rand, make galois
   * - 3
     - At m = 8 band b+2 rewrites the magnitude bank that select still reads
       for band b's last patterns. MPAR 2 and 4 never show it.
     - data corruption at the default size
     - Rotating banks, three at m = 8, with the bank index travelling with
       the band.
     - lane_backtoback_m8, lane_directed_m8, the top tests with suffix _m8;
       a_bank_rotation in the lane checker
   * - 4
     - NENG = 1 under output backpressure: egress frees a slot while the
       frame's last beats wait, and the refilled slot's descriptor is used for
       them. Popping at TLAST also lets a fourth entry into a three-entry
       order FIFO.
     - data corruption, lost frame
     - Egress copies the descriptor and pops the order FIFO when it takes the
       slot, and uses only the copy.
     - top_backpressure, top_backpressure_m8; the frame_order proof (the
       order FIFO holds one entry per held frame, so it never exceeds the
       slots, and egress takes only the DONE head) and the slot_owner proof
       (a RAM's read port is driven by egress only while egress owns the
       slot); a_order_held, a_take_head, a_order_bound in the top checker and
       a_ports_owned in the frame store checker
   * - 5
     - With s_c = 48, a locator root in a shortened column makes row and
       column passes keep disagreeing.
     - BER loss, wrong data
     - Shortened positions are known zeros: R' = +VMAX, left out of the
       five-least search, roots there rejected, V = 0 and D = 0 written,
       wholly shortened words always skipped.
     - lane_directed_m8, eng_max_shorten_m2, eng_max_shorten_m8,
       top_max_shorten, top_max_shorten_m8
   * - 6
     - Profiles reset to an iteration limit of 0 hang the first frame, a
       commit meeting a first beat had no outcome, and the encoder did not
       snapshot its profile.
     - hang, encoder data corruption
     - Profiles reset to valid values, fields cannot hold invalid values, a
       first beat meeting a commit gets the old copy, and the encoder
       snapshots on its first beat.
     - top_reset, top_reset_m8, top_commit_first_beat, top_regs,
       top_enc_reset, top_enc_commit_first_beat (also a commit in the middle
       of an encoder frame), enc_rand; the exit_bound proof shows that the
       limit stops every frame
   * - 7
     - A single decoder gate held from process to the last emit write stays
       open at least half the time, so the 40% duty target is missed.
     - target missed
     - Separate receive, process and emit gates, an ungated skip path, and
       the skip threshold chosen from the C model's skip rates.
     - make power, and ``make ber`` with ``--power-point`` (reference model
       chapter)
   * - 8
     - From a cold start the mean frame interval stays above 560 cycles for
       about 40 frames, so a short measurement reports a miss.
     - measurement undefined
     - Fixed measurement: NENG = 4, MPAR = 8, 32 warm-up frames, then the
       mean over 64 frames with the worst interval beside it.
     - perf_throughput
   * - 9
     - At h = 16 write-back asks for alpha[17].
     - minor
     - That V is never read, so it uses alpha[16].
     - eng_limits_m2, eng_limits_m8, top_rand_profiles
   * - 10
     - The duty target counted only the process and emit gates, while
       receive ran for every word. Receive alone is then enabled for half the
       cycles of a fixed four-iteration run on a frame of four
       half-iterations.
     - target missed
     - The skip test (syndromes, parity, smallest magnitude) is an ungated
       word check in iteration control. Receive takes a band again from a
       delay RAM, only when the lane decodes it, and its gate counts in the
       duty.
     - make power counts all three gates
   * - 11
     - With L = 1, a frame whose only correction is made in the row pass and
       confirmed by the column pass is reported as failed, although D is a
       proven product codeword.
     - wrong status
     - Failure is clear when every word was a codeword in the last two
       half-iterations and the last one changed no bit. The stopping rule is
       unchanged.
     - top_limit_one, eng_limit_one_late_fix_m2, eng_limit_one_late_fix_m8
   * - 12
     - Lane gates open only for a band, so gated flops may never see a clock
       edge during reset, and stale valid flags can send false candidates to
       select.
     - data corruption
     - Every gate enable is forced on while rst_n is low, and reset lasts at
       least four cycles.
     - a_gates_open_in_reset in the lane checker; every test starts from
       random initial state
   * - 13
     - Every word of a band is decoded. The count n of decoded words is 8 at
       m = 8 and wraps to 0 in three bits, so no lane is used, and write-back
       takes stale lane outputs and flags for all eight words. The same
       happens at m = 2 and 4, in most bands of half-iterations 1 and 2, and
       none of the proposed assertions sees it.
     - data corruption
     - No count is formed. A lane is used when some decoded word's prefix
       count names it, and a steer-stage assertion checks the used lanes
       against the skip mask itself.
     - eng_steer_m2, eng_steer_m4, eng_steer_m8, every engine and top test;
       a_steer_matches_skip in the engine checker
   * - 14
     - The steering test ran at m = 2 and 8 only, while the permutation fields
       have other widths at m = 4.
     - minor
     - The test also runs at m = 4.
     - eng_steer_m4
   * - S1
     - An exported frame A is followed by a hard frame B. The soft stream
       stalls with A's TLAST beat queued while ``m_axis`` is ready. With an
       output FIFO per stream and egress idle after pushing a TLAST beat, B
       is taken, drained and accepted before A's TLAST beat. If both
       TREADYs then rise together, two TLAST beats are accepted in one cycle
       and the single frame event counts one frame.
     - frames out of order, counters wrong
     - One output queue for both streams, each entry with a port bit, and
       only the head offered, on its own stream. A frame has left when its
       TLAST beat is accepted, and at most one TLAST beat is accepted a
       cycle.
     - top_soft_stall_last (FRAMES, HIST, IRQ_STATUS and irq read in and
       after the cycle both TREADYs rise), top_soft_mixed and every random
       top test; frame_order proof over both streams; a_one_stream,
       a_one_last and a_leave_in_order in the top checker
   * - S2
     - m = 8 with back-to-back exported frames. A RAM soft band buffer takes
       one 8 x 8 tile a cycle but must give 32 consecutive positions of a
       row a cycle at any offset, so a row takes about 14 reads and a frame
       about 1,480 cycles.
     - target missed
     - The soft band buffer is made of registers like the hard one (16,384
       flops at m = 8, in the design chapter), written a tile at a time and
       held still while unused.
     - perf_throughput_soft, perf_throughput_soft_code1 and
       perf_throughput_soft_code2 (mean 513.0 cycles each); the synthesis
       area is not yet measured (see the known issues)
   * - S3
     - L = 4, ET off and EXPORT on, with alpha[9] to alpha[16] written as 0
       because the algorithm chapter said the last V is never used. The
       last half-iteration writes V = 0, so every exported value is R. With
       ET on the scale also moves with the stopping point.
     - soft information silently lost
     - The exported value is the R' that half-iteration h+1 would read
       (alpha[h+1], alpha[16] at h = 16). The algorithm chapter's sentence
       is corrected, and the interface chapter names the alphas that scale
       exported values.
     - top_soft_zero_tail (bytes checked against R from the input samples),
       top_soft_codes (stops early, at the limit and at h = 16)
   * - S4
     - TUSER on the soft stream's beats before TLAST is not specified, so
       two correct designs can differ.
     - specification ambiguity
     - TUSER is zero on every beat but the TLAST beat, as on ``m_axis``.
     - the scoreboard and tb_top_handshakes check TUSER on every beat;
       a_soft_status_on_last_only in the top checker
   * - S5
     - The largest output is the (128,120) code unshortened, 14,400
       positions in 450 beats (80% of a stream at 560 cycles a frame), not
       352 beats, and its drain is about 505 cycles at m = 8. Only code 0 was
       to be measured.
     - budget misstated, worst case unmeasured
     - The figure is corrected, the soft path adds no stage, so the next
       take overlaps the queue's tail as before, and the interval is
       measured for all three codes, hard and exported.
     - perf_throughput, perf_throughput_code1, perf_throughput_code2 and
       the three soft ones; egress_drain proof over both streams
   * - A1
     - Q = 5 with the published schedule, S_R = 131,072, and half-iterations
       4 and 5 skipping every word. Scaling half-iteration 5 by the whole
       ``|W|`` sum of half-iteration 4 (16,384 x 18) gives A = 49 where its own
       statistics give 40, so skipped words write V = 8 instead of 7.
       Because most positions carry beta, a lagged sum multiplies the
       schedule by beta[h] / beta[h-1], so the normalized schedule depends
       on the beta table. A floating-point model with the same lag cannot
       show it.
     - BER loss, the feature's claim false
     - The estimate splits the previous pass into the competitor sum S_C and
       the count of beta positions N_B, and uses
       E(h) = S_C(h-1) + N_B(h-1) x beta[h]. The floating-point model has an
       ideal mode that scales each pass by its own W, and ``make ber``
       prints its 1e-5 point.
     - ``make ber SWEEP=1 FRAMES=3000 ADAPT=1 SCHEDULE=published`` for each
       code (fixed against floating point, and the ideal point beside them,
       in the reference model chapter): at code 0 the adaptive fixed point
       is 0.03 dB from the floating-point one, and the ideal point is within
       0.01 dB of the lagged estimate at every code
   * - A2
     - One context active at m = 8. The last write of h-1 is at cycle w, the
       decision at w+1, and band 0 of h is issued at w+3, where the band's
       alpha used to be taken. The division ends at w+11 or later, so band 0
       of every half-iteration would be scaled with A(h-1), and an assertion
       at the first write would pass anyway. Moving the scaling into the
       ungated write-back would also clock 64 multipliers for every frame.
     - data corruption at NENG = 1 and in any pass with one context, power
     - The scaling stays in the gated emit stage and the skip magnitude in
       iteration control. Both read A by context where they took their band
       fields, about 22 to 25 cycles after the band's first read at m = 8,
       and an assertion checks that A(h) is final at every such read.
     - eng_adapt_one_context_m2 and _m8, top_adapt_alone and
       top_adapt_alone_m8; the A check of every half-iteration in every
       engine and top-level test; a_rcv_coef_final and a_check_coef_final in
       the engine checker
   * - A3
     - NENG = 1, both contexts busy, and a frame F2 with ADAPT clear waiting
       READY. Adaptive frame F1 stops at h = 4, its context takes F2 at w+2
       with A = 32, and a division started at F1's boundary ends near w+11
       and writes A = 49 into the same context. F2's first pass writes V = 8
       for W = 20 where the table rule gives 5. F1's last pipelined sums can
       also land in F2's cleared accumulators.
     - data corruption of a frame with ADAPT clear
     - A is computed only after a continue decision. Pending sums and a
       division carry the frame's sequence number, and a take or a reset
       discards them. An assertion checks that h = 1 uses 8 x alpha[2].
     - eng_adapt_stop_then_table_m2 and _m8, eng_adapt_reset_m2 and _m8,
       top_adapt_stop_table, top_adapt_stop_table_m8, top_adapt_reset and
       top_adapt_reset_m8; the A check of every half-iteration; a_first_coef,
       a_update_current and a_snapshot_sums in the alpha adapt checker
   * - D1
     - A 3D frame with early termination off stops at h = 3L, and the failure
       flag looks only at passes h-1 and h. The last Y pass moves four Y-lines
       at x0 to other Y codewords differing in the same four rows, at the four
       z of a weight-4 Z codeword. Every Y-line and Z-line is a codeword and
       the Z pass changes nothing, so FAIL = 0, while the 16 X-lines through
       the grid have odd parity.
     - false status, converged-frame invariant broken
     - FAIL of a 3D frame is clear only when passes h-2, h-1 and h all
       decoded to codewords and passes h-1 and h changed no D bit. Early
       termination waits for three quiet passes.
     - top_3d_grid and top_3d_grid_m8 (the grid built in the Y pass of an
       L = 1 frame, the model checked pass by pass and the RTL's outputs,
       status and counters checked against it); eng_cube_grid_m2 and _m8
       (the same grid in one engine, with the D of every write-back checked
       against the model's pass); the converged-frame
       assertion over X, Y and Z lines in the convergence checker
   * - D2
     - A Z band rewrites the other m - 1 rows of each word from its copy in
       the band-delay FIFO, which held {D, R', R}. R' cannot give V back once
       R + V has saturated (R = 15, V = 31 gives 16), so after a Z pass every
       row but the one decoded would hold a wrong V.
     - data corruption
     - The FIFO holds each word as it was read (R, V and old D), the emit
       feed forms R' again at its output, and the held-word ring carries
       whole samples.
     - top_3d_vsat_q4 and top_3d_vsat_q6 (large alpha, V near saturation),
       eng_cube_m8, eng_cube_m4_q6, lane_cube_m8; a_merge_word in the
       write-back checker and the emit feed checker's recomputed R'
   * - D3
     - Encoder at s_x = 12: a frame is 320 output beats, but a Z parity RAM
       with one word per y needs 352 read-modify-writes and 160 parity
       reads, and one input beat can finish three 14-bit information rows.
     - stated rate missed
     - The row path finishes up to two rows a cycle, and the Z parity sits in
       two banks by the parity of y, kept in flops.
     - enc_cube_rate and enc_cube_rate_all (back-to-back cube frames, output
       always ready, interval and idle cycles checked); top_enc_cube_loopback
   * - D4
     - m = 8, L = 4, a square frame in one context and a 3D frame in the
       other. Each square half-iteration waits behind a 3D pass of 1,024 or
       2,048 cycles, so the square slot is DECODING for about 11,700 cycles
       against an exit bound of 4,841 and a READY limit of 9,682.
     - assertion and proof failures, figure misstated
     - The exit bound's longest wait is taken per engine over the longest
       pass either context can run, and the checkers, the READY limit and
       the exit_bound proof use the other context's code. The design chapter
       gives the square frame's bound in a mixed engine.
     - top_3d_engine_mix and top_3d_engine_mix_m8, eng_mixed_m2, eng_mixed_m8
       and eng_mixed_m4_q4; the exit_bound proof with a 3D context; the wait
       and frame bounds of the engine and frame store checkers
   * - E1
     - NENG = 4, MPAR = 16, back-to-back unshortened (128,106) frames.
       Egress takes one chunk of one row a cycle, so a 106-bit row costs two
       cycles (64 + 42 bits), 212 cycles a frame, and frames leave about
       every 229 cycles against 202. (128,113) gives about 243 against 229.
     - target missed
     - At m = 16 the hard and soft extractors take the next 64 positions
       every cycle across row ends, from two row segments. The drain bound
       is restated for m = 16 (242 cycles, 251 for 3D frames).
     - perf_throughput_m16, _m16_code1, _m16_code2 and their soft twins;
       egress_square_sweep_m16 and egress_cube_sweep_m16; a_drain_time and
       a_cube_drain_time in every MPAR = 16 test
   * - E2
     - Encoder at MPAR = 16, back-to-back unshortened (128,106) frames. The
       22 parity rows leave as 22 beats while the next frame brings 13.3
       rows, and a row queue of 4 rows stalls the input about 12 cycles a
       frame.
     - target missed
     - The row queue holds 16 rows at MPAR = 16, and the encoder's rate
       argument states the parity burst.
     - enc_rate_m16 (back-to-back largest frames of each code at
       MPAR = 16, output always ready, interval at most E_i + 4), and the
       encoder checker's queue assertions in every MPAR = 16 encoder test
   * - E3
     - MPAR = 16, a square pass or a 3D X or Y pass, with the offsets sized
       for the 16-read Z band. The word-check result of band k is held until
       its release about 22 cycles after its start, but band k+1's result
       overwrites it at 16, so a band is skipped and steered with its
       successor's mask, and the lane's five-least list is overwritten the
       same way. The band ring's 8 records are rewritten before the
       write-back follower reads them.
     - data corruption
     - Receive's list, band fields, bank and span and iteration control's
       word-check results have two entries by band parity at m = 16, and the
       band ring has 16 records. Assertions check that no entry or record is
       overwritten before its last reader.
     - eng_steer_m16, eng_cube_steer_m16 (consecutive X and Y bands with
       different skip masks), eng_two_contexts_m16, eng_cube_m16,
       lane_backtoback_m16 and the top tests at MPAR = 16 against the model;
       a_hold_write_free and a_hold_band_entry (lane checker), a_result_once
       (iteration control checker), a_ring_room (engine checker)
