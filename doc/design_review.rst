Design review
=============

Each row below is a fault of the architecture shown by a concrete failing
case, with its severity, its fix and the test or run that covers it. Rows 1
to 10 are the faults of the design review, and their fixes are part of the
architecture. Row 11 is a fault of the corrector's window rule that the
review does not list, and its fix is in the specification under Moment
windows.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 25 25

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Solver at W = 18 with a tone near -3 dBFS. A centered variance times
       N^2 is about 2^64, so the binary32 product of the two variances
       overflows, D becomes infinity, rsqrt(D) is zero and both coefficients
       become zero. Every check passes and Q is forced to zero from the next
       chirp. With a larger phase error D is NaN and the channel is rejected
       in every window.
     - high, silent corruption
     - Moments are converted with exponents lowered by 2W, which is exact.
       D and rsqrt(D) must be finite and positive or the channel is
       rejected.
     - ``sfu`` (W = 18 cases whose unscaled D would be infinite or NaN, and
       forced infinite and NaN D), ``iqc_top_w18`` (W = 18 with one tone on
       each channel, near -3 dBFS on channel 0 and up to -0.3 dBFS on the
       others, bit-exact). Its vector generator
       (``dv/tb/gen_top_vectors.py``) stops unless at least eight channels
       would overflow binary32 in vI*vQ without the scaling.
   * - 2
     - Two requests pushed back to back into an idle block fetch both rows
       at once, and the second waits about 3,600 cycles in its buffer, so its
       latency is about 7,300 cycles.
     - high, latency target missed
     - A fetch starts only when no other row is in flight or waiting and the
       request on the lanes has at most ``HK_FETCH_LEAD`` cycles left.
     - ``top_accept`` latency monitor with a full queue, ``top`` and
       ``top_corners`` back-to-back pushes into an idle block
   * - 3
     - At proof size (4-element subarrays, two lanes, eight angles) an
       accumulator is revisited every 5 cycles and a substitution step lasts
       4, against a lane loop of 8 or 9. Stale values are read and the order
       proof fails, or the latency bound formula is wrong.
     - high, wrong result at proof size
     - Issue periods are the larger of the work per lane and the lane loop,
       with idle slots. The latency bound uses the same periods.
     - ``top_proof`` against the model at proof size, with the package's
       bound against the specification's formula, and the proofs
       ``cov_order`` (accumulation order, k-induction depth 10) and
       ``top_order`` (every record within ``HK_LATENCY_BOUND``, k-induction
       depth 8)
   * - 4
     - Forward-backward pass writes (0,1) before its mirror (14,15), which
       then averages with an already averaged and scaled value.
     - high, wrong matrix
     - Each mirror pair is one step that reads both raw values and writes
       both, 72 steps.
     - ``cov`` (asymmetric raw matrix), ``top_accept`` bit-exact records
   * - 5
     - With the ring full or WREADY low for two request times, the static lane
       schedule finishes a third request while ``hk_spec`` still holds the
       second, so a record is overwritten or dropped.
     - high, lost or mixed records
     - Result credits. A covariance starts only with a credit, which returns
       at that record's WLAST. ``hk_spec`` takes its reciprocals at a fixed
       offset.
     - ``top_corners`` full queue for 20,000 cycles behind a one-record ring
       held full, behind WREADY held low, and behind both, with the requests
       that leave the queue counted and every tag once and in order
   * - 6
     - Splitting a multiplicand of a complex multiply-accumulate needs two
       lane operations per step. Substitution grows to about 4,358 cycles,
       latency to about 5,800 and occupancy to about 5,550, while a
       worst-case error bound for binary16 multiplicands straddles 0.5 dB.
     - high, targets at risk
     - The 500-trial precision run comes before the schedules are frozen. The
       split is limited to the scale steps (``LOP_SCALE2``), which have a
       free product slot. A miss beyond that is reported and the numerics
       are redesigned, not the budget.
     - ``make model`` precision run, ``top_accept`` 500 trials through the
       RTL
   * - 7
     - The host writes a row address, the block is reset, and the push word
       then runs on a zero address with a reset ring base and writes outside
       the host's ring.
     - medium, memory corruption
     - A staged-address valid bit and a queue enable bit, both cleared by
       reset. A push without them gets PSLVERR.
     - ``top_corners`` reset between the push words, a push after a reset
       with the address staged again and the queue not enabled again, and
       APB access in the first cycle after reset
   * - 8
     - The stream sink lowers TREADY for one cycle and the offered beat is
       replaced without a handshake.
     - medium, protocol violation
     - The output holds an unaccepted beat. Samples arriving meanwhile are
       discarded, counted and flagged.
     - ``iqc_top_corners`` sink stalls with the AXI4-Stream handshake
       assertion, ``iqc`` unit test
   * - 9
     - The host changes W from 18 to 14 while the solver works on a W = 18
       window. The offsets come out 16 times too large and the set is
       accepted.
     - medium, silent corruption
     - W is captured at window start and travels with the sums. A new W
       takes effect at the next window start.
     - ``iqc`` (``solve_wlog_o`` equal to the solved window's W in every
       cycle of every solve, WLOG moved to 15 to 18 in every cycle of two
       solves, and WLOG written 0 to 6 cycles after the last sample of a
       window), ``sfu`` (``solve_wlog_i`` moved from the cycle after the
       start of a W = 18 and a W = 14 run, results of the W given with the
       start), ``iqc_top_w18`` (W = 14 written after the last sample of the
       W = 18 window, and reads right after the write show ``IQC_CTRL`` at
       W = 14, the solver busy and ``IQC_SOLVED`` clear, then
       ``IQC_SOLVED`` within the solver's bound and before the swap, and the
       set of W = 18 against the model), ``iqc_top_ctrl`` (WLOG 15 written
       within a W = 14 window and kept while it is solved, against the
       model), ``iqc_top_corners`` (change mid-window)
   * - 10
     - With four stages after the input register a sample reaches the
       stream in cycle t+5.
     - medium, requirement missed
     - Four stages counting the input register, with the coefficient lookup
       merged into DC subtraction.
     - latency assertion in ``hk_iqc``, cycle-exact stream checks in
       ``iqc`` and ``iqc_top``
   * - 11
     - A channel loses half its samples in a window to out-of-order
       arrivals. If a sequence error only sets a sticky bit, the channel is
       solved with N = 2^W, and a balanced channel gets coefficients that
       pass every check and lower image rejection to about 15 dB.
     - high
     - A sequence error discards the window for every channel and a new one
       starts at the next channel 0 sample, also after reset.
     - ``iqc_top_corners`` dropped channel with estimation on and the next
       window solved after a reset, against the model, ``iqc`` windows
       broken by skipped and repeated channels
