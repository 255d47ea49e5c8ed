Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second time later on the same terms. Each
row is a failing case they showed, what was done about it, and the test or
run that covers it. A test name in the last column is a test in
``dv/tb/*/tests.list``.

First review
------------

===  =========================================================  ==============  ===================================================  ======================================
#    failing case                                               severity        fix                                                  covered by
===  =========================================================  ==============  ===================================================  ======================================
1    A skipped word under a gated emit writes the previous      data            Skipped words are written by an ungated skip path    eng_skip_sign (engine), the engine
     word's values, or is never written, so a frame can be      corruption,     from the band-delay FIFO (D = y, V from alpha and    checker's written-once assertion
     reported converged with a row of D that is not y.          false           beta, changed flag). The lane gates cover only the
                                                                convergence     decoder.
2    Peterson's singular cases (t = 2 with S1 = 0 and S3        data            A locator is accepted only with degree at most t,    alg_singular, alg_rand
     nonzero; t = 3 with S1 = S3 = 0 and S5 nonzero, or         corruption      exactly that many distinct roots in unshortened
     S1^3 = S3 with S5 not S1^5) give a locator that always                     positions, and consistent syndromes.
     succeeds.
3    At m = 8 band b+2 rewrites the magnitude bank that         data            Three rotating banks at m = 8, the bank index        lane_backtoback_m8, the lane
     select still reads for band b's last patterns.             corruption      travels with the band, and an assertion forbids      checker's bank assertion
                                                                                writing a bank that select holds.
4    NENG = 1 under backpressure: egress frees a slot while     data            Egress copies the descriptor and pops the order      top_backpressure
     the frame's last beats wait, and the refilled slot's       corruption,     FIFO when it takes the slot, and uses only the
     descriptor is used for them.                               lost frame      copy.
5    With s_c = 48 a locator root in a shortened column makes   BER loss,       Shortened positions are known zeros: R' = +VMAX,     lane_directed_m8, top_max_shorten
     rows and columns disagree.                                 wrong data      out of the five-least search, roots there rejected,
                                                                                V = 0 and D = 0 written, wholly shortened words
                                                                                skipped.
6    Profiles reset to an iteration limit of 0 hang the first   hang, encoder   Profiles reset to valid values, fields cannot hold   top_reset, top_commit_first_beat
     frame; a commit meeting a first beat had no outcome; the   data            invalid values, a first beat meeting a commit gets
     encoder did not snapshot its profile.                      corruption      the old copy, the encoder snapshots on its first
                                                                                beat.
7    A single decoder gate held from process to the last emit   target missed   Separate process and emit gates, an ungated skip     make ber reports the predicted duty;
     write stays open at least half the time.                                   path, and the skip threshold chosen from the C       make power is not built yet
                                                                                model's skip rates.
8    From a cold start the mean frame interval stays above 560  measurement     Fixed measurement: NENG = 4, MPAR = 8, 32 warm-up    not built yet (throughput test)
     cycles for about 40 frames.                                undefined       frames, then 64 frames.
9    At h = 16 write-back asks for alpha[17].                   minor           The V written there is never read, so it uses        eng_limits (limit 8)
                                                                                alpha[16].
===  =========================================================  ==============  ===================================================  ======================================

Second review
-------------

===  =========================================================  ==============  ===================================================  ======================================
#    failing case                                               severity        fix                                                  covered by
===  =========================================================  ==============  ===================================================  ======================================
10   The duty target counted only the process and emit gates,   target missed   The skip test (syndromes, parity, smallest |R'|)     the engine checker's assertion that a
     while receive ran for every word, which alone is at least                  moved into iteration control as an ungated word      skipped band never opens its lane's
     half the cycles of a fixed four-iteration run on a frame                   check. Receive takes each band again from a          receive gate; make power is not built
     of four half-iterations.                                                   one-band delay, only for decoded words, and its      yet
                                                                                gate counts in the duty.
11   With L = 1, a frame whose only correction is in the row    wrong status    Failure is clear when every word was a codeword in   top_limit_one,
     pass and whose column pass confirms it is reported as                      the last two half-iterations and the last one        eng_limit_one_late_fix
     failed, although D is a proven product codeword.                           changed no bit. The stopping rule is unchanged.
12   Lane gates open only for a band, so gated flops may never  data            Every gate enable is forced on while rst_n is low,   the lane checker's reset assertion;
     see an edge during reset and stale valid flags can send    corruption      and reset lasts at least four cycles.                every test runs from random initial
     false candidates to select.                                                                                                     state
===  =========================================================  ==============  ===================================================  ======================================
