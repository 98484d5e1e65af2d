Hakea-RSP verification
======================

The block has one transaction-level reference model, written in Python from
the Hakea-RSP specification and the Hakea-RSP interface document. The
testbenches replay vector files that the model writes and compare the design
against them bit for bit. Expected values never come from the design.

Reference model
---------------

The model lives in ``dv/model``. Fused operations use exact integer
arithmetic. A finite binary16 value is held as an integer times ``2^-24`` and
a finite binary32 value as an integer times ``2^-149``, so every sum of
products is an exact integer before its one rounding. No float takes part in
a bit-exact result.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``hakea/fp.py``
     - binary16 and binary32 decode and encode, ``RNE32`` and ``RNE16`` of
       exact values, ``H``, ``F``, ``ADD``, ``RECIP`` and ``RSQRT`` (the
       latter from an exact integer square root)
   * - ``hakea/lane.py``
     - the real unit with its special cases and status bits, the six lane
       opcodes
   * - ``hakea/request.py``
     - calibration, covariance chains, averaging, loading and scaling,
       Cholesky with clamp, substitution, peaks, powers, flags and the
       32-byte record
   * - ``hakea/host.py``
     - registers, push rules, tags, record order and ring addresses of the
       request path
   * - ``hakea/iqc.py``
     - the corrector cycle by cycle: ingest and sequence rule, four-stage
       stream with the discard rule, moment windows, solver, pending set and
       swap, counters and status
   * - ``hakea/capon_ref.py``
     - NumPy float64 Capon reference
   * - ``hakea/precision.py``, ``hakea/scenario.py``
     - the two-target trials
   * - ``hakea/iqsignal.py``
     - imbalanced multi-tone signals and the image-rejection measurement
   * - ``hakea/gen_request.py``, ``hakea/gen_iqc.py``
     - stimulus and expected results for the vector files
   * - ``hakea/params.py``
     - the production and proof sizes, as in the design's package
   * - ``hakea/operands.py``
     - random binary16 and binary32 operands drawn by class

The scripts beside the package are run from the repository root:

.. list-table::
   :header-rows: 1

   * - Command
     - Purpose
     - Time on 8 cores
   * - ``python3 dv/model/test_model.py``
     - self-tests, also runnable with ``python3 -m pytest dv/model``
     - 16 s
   * - ``python3 dv/model/precision.py``
     - 500 two-target trials against the float64 reference
     - 16 s
   * - ``python3 dv/model/image_rejection.py``
     - image rejection of the corrector on 2^16-sample windows
     - 2 s
   * - ``python3 dv/model/gen_vectors.py --out DIR``
     - every vector file, production size
     - 45 s
   * - ``python3 dv/model/gen_vectors.py --out DIR --proof-size``
     - request-path vector files at the proof size
     - 10 s

The self-tests compare the real unit with SoftFloat's binary32 ``mulAdd``
(``softfloatpy``) on 40,000 cases whose second product is -0, including the
invalid flag and the absence of an overflow flag, and with an independent
Fraction evaluation on 20,000 cases with two products. ``RECIP`` is compared
with SoftFloat's division, and ``RSQRT`` is checked to lie within half an
ulp of the exact value by squaring the rounding interval bounds. ``H`` and
``F`` are compared with SoftFloat for every binary16 code and 20,000
binary32 values.

Precision study
---------------

The array is a uniform linear array of 48 elements at half-wavelength
spacing, processed as 16-element subarrays. Steering angle ``a`` points at
``sin(theta) = -1 + 2a/128``, a grid uniform in sine space over [-1, 1), and
its words are ``exp(j*pi*i*sin(theta))`` rounded to binary16 per part.

Each trial has two unit-amplitude targets with independent uniform phases,
half a beamwidth apart. We take the half-power beamwidth of a 16-element
subarray at broadside, ``0.886 * 2/16`` in sine space, so the targets are
0.0554 apart (3.5 grid steps). Their centre is uniform in [-0.75, 0.75]. The
noise is complex white Gaussian at 20 dB SNR per element, the loading factor
is ``lambda = 0.01`` and the calibration is identity. Trial ``k`` is seeded
with ``(20240611, k)``.

A trial is a hit when the two strongest peaks of the model and of the
float64 reference have the same angle indices (as a set, since two peaks of
nearly equal power may swap places) and each of those peaks has a power
within 0.5 dB of the reference's power at the same index. When either side
has fewer than two peaks, its peaks are compared as they are.

.. list-table::
   :header-rows: 1

   * - Scale-step pivot
     - Hits of 500
     - Worst power error
   * - split, ``y = (rh, rl)`` (specified)
     - 500
     - 0.057 dB
   * - unsplit, ``y = (H(r), +0)``
     - 500
     - 0.085 dB

The target is 95%. In every trial the reference's two strongest peaks lie
within two grid steps of the true targets.
With a lighter load the binary16 multiplicands show more. At ``lambda =
0.001`` the split variant hits 499 of 500 (worst 0.40 dB) and the unsplit
one 497, and at ``lambda = 0.0001`` they hit 490 and 488 (worst 0.80 and
1.03 dB). ``precision.py --lam`` reproduces these runs.

Rows without noise show where the binary16 factor stops. For a single
noiseless tone the rounding of ``U`` leaves later pivots of the rank-two
matrix near zero, so with ``lambda`` around 0.001 some round to nonpositive
values and are clamped, and below about 0.0005 the clamped factorization
overflows and the request returns NaN denominators and no peaks. The
directed set holds a tone in the narrow band where a clamp still gives a
finite spectrum.

Image rejection
---------------

Channel 0 carries the case that "Quadrature imbalance compensation
algorithm based on statistical properties of signals in CO-QPSK system"
(Chinese Optics Letters, 2012) simulates first, an amplitude ratio of 1.528
with 30 degrees of phase error. Channels 1 to 15 sweep the phase error from
-35 to +35 degrees in 5-degree steps at the same ratio. Each channel sees
four bin-centred complex tones of amplitude 2,600 with white noise at 20 dB
total SNR, random DC offsets up to 300 and 16-bit quantization. The coefficients are solved
bit-exactly on one window of 2^16 samples and applied to the next. The worst
tone-to-image ratio after correction is 54.3 dB over all channels (about 9
dB before), against the 45 dB target. At 2^14 samples it is 48.8 dB.

These figures are of ``dv/model/image_rejection.py`` (seed 7, tones at known
bins). The acceptance figure is measured by ``iqc_top`` on the stream that
the block writes, with the tones found in its spectrum, and is given in the
README.

Interpretations
---------------

Where the specification leaves a choice open, the model takes the reading
below.

.. list-table::
   :header-rows: 1

   * - Case
     - Model's reading
   * - a nonzero exact value that rounds to zero (``ADD`` with a large
       negative ``k``, ``Ld``, ``Fl``, a peak power)
     - the zero keeps the sign of the exact value, as IEEE 754 does
   * - record flag bit 6
     - reserved and zero. No lane operation can overflow, because two
       binary16 products cannot lift a finite binary32 addend past the
       overflow threshold
   * - chirp bit of ``tuser`` on a channel other than 0
     - zero, since the marker is ignored there
   * - a solved set in which every channel is rejected
     - becomes pending with an empty mask, and its swap counts in
       ``IQC_SWAPS``
   * - solver duration
     - at most ``SOLVE_GUARD`` (8,192) cycles after the window's last
       sample; the corrector vectors keep chirp markers and register checks
       out of that interval
   * - a swap while correction is disabled
     - takes place as usual, only the output ignores the coefficients
   * - ``TAB_ADDR`` while a request is queued or in flight
     - stays writable and readable, since only ``TAB_DATA`` reaches a
       table; ``TAB_DATA`` gives PSLVERR without advancing

Tests
-----

``make test`` runs the programs of ``dv/tb/tests.list``. Each testbench is
self-checking, starts from random initial state with assertions on, has a
cycle watchdog and ends with ``TEST PASSED`` only when every check passed.
``scripts/run_test.sh`` passes a test only on that last line with a zero
exit and no failure line anywhere in its log (``TEST FAILED``, ``ERROR``,
a Verilator error or a failed assertion), and stops a run still going after
``TEST_TIMEOUT`` seconds (an hour by default) as failed. The ``model`` test
is a Python command instead, which must end on ``N passed, 0 failed`` with
no ``FAIL`` line. A test marked
``known`` in the list counts as known only when its log shows a failing
check, a failed assertion or the watchdog, as a killed mutant does, and a
build error, a crash or a time-out fails it. A known test that passes fails
too, so that the known issues stay true.
The top-level benches hold the required figures as constants of their own
(4,600 cycles of latency, a request every 4,800 cycles with a 64-cycle
memory and four reads outstanding, a 32-entry queue and 500 trials) and
compute the specification's Latency bound from its formula. At time zero
they check the package of the design against these, so that the design's
own parameters cannot ease a target. The terms of the bound that the
specification names but does not give a figure for (calibration,
forward-backward, column, special-function, spectrum and write cycles) are
taken from the package by name, and so are the lane drains after the last
covariance and substitution issue. The benches check only that each drain is
at least the six lane stages.
Unit testbenches take their expected values from small exact references
beside them (``dv/tb/gen_*_vectors.py``), which were written from the
specification. The generators of ``cov`` and ``chol`` stop when the model
disagrees with a case. The lane reference is checked against SoftFloat
``mulAdd`` where one product is zero, and the ``sfu`` reference against an
exact rational evaluation of a sample of its sweeps. The ``snap`` and
``spec`` references are not compared with the model. The top-level programs
use the model's files.

A record counts in the latency figures only when the ring had room for it
and the two records before it at its row's last beat, because the bound
holds only with the ring not full. Each measurement limits the records it
leaves out. The limit is zero where the ring is emptied as records arrive
or before each request, and in ``top_accept``, whose ring of 512 records
holds all 500 trials with ``RING_RD`` left at zero. In the directed script
it is the number of records whose push found fewer than three free places.

.. list-table::
   :header-rows: 1

   * - Test
     - Scope
   * - ``cfma``
     - directed operand classes, random operations and SoftFloat ``mulAdd``
       cases on all lanes and both ports, latency on every cycle
   * - ``sfu``
     - every exponent and class, three full significand sweeps, port
       priority, solver cases for every reject reason, W = 18 cases whose
       products would overflow binary32 without the 2^-2W scaling, a
       forced infinite or NaN D, and ``solve_wlog_i`` moved from the cycle
       after the start of a W = 18 and a W = 14 run, whose results must stay
       those of the W given with the start
   * - ``cov``, ``cov_proof``, ``cov_lanes``, ``cov_fp``
     - normalized matrix, exponent, floor and flags bit for bit, including
       the mirror-pair case, and the binary32 datapath alone
   * - ``chol``, ``chol_proof``
     - every rsqrt, pivot pair, store write-back, substitution issue and
       denominator, clamps and resets
   * - ``spec``, ``spec_proof``
     - peak rule, ties, flat minima, edges, NaN, record timing
   * - ``ctl``, ``ctl_proof``, ``ctl_channels``
     - every register and access rule, push rules, ring wrap and full wait,
       interrupts, reset between push words, and with two channels the
       reject fields and coefficient select of absent channels
   * - ``snap``, ``snap_proof``
     - AXI bursts and outstanding limit under backpressure and errors,
       calibration bit for bit
   * - ``iqc``
     - corrector pipeline cycle by cycle, discards, windows broken by
       sequence errors, swaps and overrun, WLOG written 0 to 6 cycles
       after the last sample of a window, ``solve_wlog_o`` equal to the W of
       the solved window in every cycle from the solve start to its done
       cycle, and two solves with WLOG moved to 15 to 18 in each of their
       cycles
   * - ``iqc_two``
     - the ``iqc`` bench built with ``HK_LAYOUT_CHANNELS=2``, where in-order
       frames raise no sequence error, windows complete and sets swap, and a
       skipped or unbuilt channel is flagged
   * - ``iqc_seed2`` to ``iqc_seed4``, ``iqc_two_seed2`` to ``iqc_two_seed4``
     - the ``iqc`` and ``iqc_two`` benches from Verilator seeds 2 to 4, which
       change the power-up values and the bench's random stimulus. Each run
       has two resets inside an open window, each followed by a swap, and
       every beat, event and register is compared with the model
   * - ``cfma_one``
     - the ``cfma`` bench and vector files with ``HK_LAYOUT_LANES=1``, the
       layout size of ``hk_cfma``
   * - ``cov_sub8``
     - the ``cov`` bench with ``HK_LAYOUT_SUB_LEN=8``, the layout size of
       ``hk_cov``, on the cases of ``cov`` written for that subarray
   * - ``chol_sub8``
     - the ``chol`` bench with ``HK_LAYOUT_SUB_LEN=8``, the layout size of
       ``hk_chol_factor``, on the whole of ``hk_chol`` with cases of that
       size
   * - ``chol_subst``
     - ``hk_chol_subst`` alone in the ``chol`` bench with
       ``HK_LAYOUT_LANES=4`` and ``HK_LAYOUT_ANGLES=64``, its layout size.
       The factor part does not build with four lanes at a 16-element
       subarray, so the bench holds the factor store and the pivot pairs
       with the model's values and starts the substitution in the cycle
       ``hk_chol`` would. It checks every substitution issue, the release
       and every denominator, but not the flags and context that
       ``hk_chol`` adds
   * - ``model``
     - self-test of the model against SoftFloat and exact checks
   * - ``top``, ``top_stress``, ``top_proof``
     - the model's directed host script bit for bit, twice under random
       backpressure, and at proof size
   * - ``top_accept``
     - the 500 trials, latency and request period
   * - ``top_corners``
     - flagged rows, error responses, full queue and ring, refusals, resets
       in mid-traffic and around the push words
   * - ``iqc_top``, ``iqc_top_w18``, ``iqc_top_corners``
     - corrected stream bit for bit, image rejection, W = 18, reject reasons,
       missing chirp marker, window size changes, sequence errors,
       backpressure and resets. In ``iqc_top_w18`` the write of W = 14 must
       follow all 2^22 samples of the W = 18 window, reads right after it
       must show ``IQC_CTRL`` with W = 14, the solver busy, no set pending
       and ``IQC_SOLVED`` clear, and ``IQC_SOLVED`` must then be read within
       8,192 cycles and a few more of the last sample, before any swap, with
       one window counted
   * - ``iqc_top_ctrl``
     - at production size, ``IQC_CTRL`` written while samples arrive, each
       write decided in the cycle of one sample (``A`` lines of the stream,
       below) and applying from that sample. ``ESTIMATE_EN`` is set on the
       first sample of a window, cleared on the sample after the last one
       (the window is solved) and on the last one (it is discarded), and set
       on channel 3 (the window waits for channel 0). ``WLOG`` is moved to
       15 within a window and stays there while the window is solved at
       W = 14, a ``WLOG`` of 19 is refused with ``CORRECT_EN`` unchanged,
       and ``CORRECT_EN`` toggles with a set active, for four samples and
       for ten frames. Three windows are solved and swapped in. At the
       second swap ``CORRECT_EN`` is set, and at the third it is cleared, by
       a write whose setup cycle is that of the chirp-marked channel 0
       sample, with the previous set active, so the marked sample and every
       later one must carry the new set's correction (or none) and the
       sample in the cycle before it none (or the old set's). The generator stops unless
       moving either write or either swap by one sample changes one of
       those two beats, and the bench counts one write of each value set up
       on a marked sample. Every beat, the three solved sets and nine
       register checkpoints against the model, and the setup cycle of every
       write against its sample
   * - ``top_sfu_share``
     - at production size, two windows of 2^14 frames solved and swapped
       in while the 32-entry queue is kept full with requests that share
       one calibration, on a 64-cycle memory with four reads outstanding.
       The bench times one request alone from its push to its WLAST,
       finds the first solve's start from the stream (the fifth cycle after
       the window's last sample) and starts the queue at a cycle from which,
       whole lane periods later, a record's WLAST falls 128 cycles plus the
       spectrum and write cycles after that start. The first solve must
       then hold every Cholesky issue of one request (16) and the four
       reciprocals of one spectrum. Every record bit for bit and every beat
       and register checkpoint against the model, latency and request
       period against the targets and the Latency bound, the predicted
       cycle of the window's last sample, each solve at most 8,192 cycles
       long as ``solve_busy_o`` of the special-function unit shows it, and
       in each solve at least one Cholesky or spectrum issue to the unit
       and the queue read full. The Cholesky and spectrum issues of each
       solve are reported, 16 and 4 in the first and 3 and 0 in the second
       in the run of ``make test``
   * - ``top_arith``
     - at proof size, the requests of ``dv/tests/cases/top_arith.txt``:
       calibrated parts whose exact value lies below 2^-14 and rounds to a
       normal number, exact cancellation to +0 in calibration, in
       covariance chains and in mirror pairs, a NaN and the largest
       binary16 value in a steering vector (a NaN and an infinite
       denominator), bit for bit with and without backpressure, and each
       alone in the same number of cycles
   * - ``top_reset``
     - at proof size, a reset at five points of a request (right after the
       push, during the row reads, during the lane work, with a record held
       by WREADY, between WLAST and the write response), an APB write and an
       ADC sample in the first cycle out of reset, then a request from the
       address written there, bit for bit. Last, an ``IQC_CTRL`` write that
       turns estimation on has its setup phase in the first cycle out of
       reset, together with the first sample of ``iqc_race_samples.txt`` on
       channel 0. That window must give the model's set 0, its reject
       reasons while pending and its coefficients once a chirp marker swaps
       it in. ``IQC_STATUS`` is read back to back while it is solved, and
       the window is then sent again from a reset and reset once more after
       the first read set up at half the busy span that was seen, which
       must show the solver busy and no set pending, with ``irq_o`` low
       under every enable. After that reset ``IQC_STATUS``, ``IQC_CTRL``,
       ``IRQ_STATUS``, ``IRQ_ENABLE``, both reject registers, the four
       counters and the active coefficients of every channel must read
       their reset values. The second race window follows at once, and
       under every enable ``irq_o`` must stay low, and ``IRQ_STATUS``,
       ``IQC_WINDOWS``, ``IQC_STATUS`` and ``IQC_REJECT0`` read zero past
       the solver bound of the abandoned window, until the new set is
       solved. That set must be the model's set 1 with ``IQC_SOLVED`` and
       ``IQC_REJECT`` alone, one window counted, and a chirp-marked frame
       and the next one must swap it in and be corrected with it
   * - ``top_irq_race``
     - at proof size, a write of one to ``DONE`` and ``WRITE_ERR`` timed so
       that a record's write response falls before, in and after its setup
       cycle. The bits must stay set exactly when the response is not before
       that cycle, and ``irq_o`` must rise two cycles after a response or
       after the setup cycle of a write that enables a set bit, and fall two
       cycles after the setup cycle of a clearing write
   * - ``top_apb``
     - at proof size, writes with partial strobes to every writable
       register, ``TAB_DATA``, ``IRQ_STATUS`` and ``REQ_PUSH`` (PSLVERR, no
       effect, no push and no refused push), ``WLOG`` on both sides of its
       limits, and accesses with ``PPROT`` set and address bits 1:0 nonzero,
       ending with a request staged that way, bit for bit
   * - ``top_ring``
     - at proof size, a full ring reached through the 16-bit wrap of
       ``RING_RD`` (0xfffd with four records, 0xffff with one), the writer
       waiting, ``STATUS`` with requests queued and in flight behind it,
       and the release with ring addresses modulo the ring size, then
       DECERR on a row beat and on a record, which must act as SLVERR does
   * - ``top_queue_race``
     - at proof size, pushes swept cycle by cycle across the pop that a
       ``RING_RD`` write sets off, in trials that repeat cycle for cycle
       from reset. The queue is full with an aligned address, with a
       misaligned one and with ``QUEUE_EN`` cleared, and one below full
       with two pushes four cycles apart, the first of which fills it.
       The bench keeps its own queue count from the pushes the block
       accepts and the pops it sees, each in the cycle before the first
       ARVALID of a row, and judges every push of the test against the
       count, ``QUEUE_EN`` and the staged address as they stood at the
       start of its setup cycle: PSLVERR, no wait state, every cause in
       ``PUSH_ERR``, the ``PUSH_ERR`` interrupt bit and the tag. Every
       ``STATUS``, ``REQ_TAG``, ``PUSH_ERR`` and ``IRQ_STATUS`` read is
       compared with the same state, ``STATUS`` in all its fields with
       requests in flight counted from the pop to the write response.
       Pushes set up one cycle before, in and one cycle after the pop must
       be reached at both levels. ``PUSH_ERR`` bit 1 is not compared after
       a push with no address staged, because the interface does not say
       whether the kept ``REQ_ADDR`` counts as misaligned then
   * - ``top_shared``
     - at proof size, the ``iqc_reject`` stream while every distinct request
       of the directed script is pushed again and again, so the solver
       shares the special-function unit with the Cholesky and spectrum
       units, with beats, register checkpoints and records against the
       model
   * - ``iqc_top_reject``
     - at proof size, four windows of 2^14 frames with every reject reason,
       x_Q exactly twice and exactly half of x_I (passing the gain check
       with a zero determinant), x_Q a rounded multiple of x_I whose
       rounded determinant is negative, a set with every channel rejected that
       swaps in with an empty mask, sets that change only the even and then
       only the odd channels, a chirp marker on channel 9 before each swap,
       one swap with correction off that shows once it is on again,
       and a reset with a set pending, after which a marker swaps nothing,
       with every beat and checkpoint against the model
   * - ``iqc_top_race``
     - at proof size, two windows of 2^14 frames so that the second set is
       solved while the first is pending, and a chirp marker placed one
       cycle before, in, one and two cycles after the cycle of that solve,
       which first runs measure from ``irq_o`` and from ``IQC_WINDOWS`` read
       in every cycle around it, and must agree. A marker up to the
       solve swaps the first set and leaves the second pending without
       overrun, and a later one swaps the second after its overrun
       (interface, Where requests meet)
   * - ``top_registers``
     - at proof size, all ones and a pattern written to every writable
       register (only the fields of the register table are kept), reads
       and writes of every unmapped word and writes to every read-only
       register (PSLVERR, and every register unchanged), writes of zero and
       of other bits to ``IRQ_STATUS``, enable bits above bit 9,
       ``PUSH_ERR`` and ``REQ_ADDR`` kept through an accepted push, each
       address bit below bit 6 set alone, a full queue together with every
       other push cause, the index at the end of both tables, table and
       ring writes and a ``TAB_DATA`` read right after a push (PSLVERR), a
       push right after ``QUEUE_EN`` is set or cleared, a ``TAB_DATA`` write
       decided one cycle before and one after the last write response
       (refused, then accepted), and the solver busy bit of
       ``IQC_STATUS``, which the corrector scripts mask, read in every
       transfer while one window of 2^14 frames is solved. The corrector
       events are timed from the cycle t of their sample on the ADC ports,
       at the cycles E of the interface document (Interrupts): a sequence
       error in t+2, a discard in t+4 and a swap in t+1. ``IRQ_STATUS`` is
       read in every cycle from E-1 (E-3 for the discard) to E+3, and
       ``IQC_SEQ_ERRORS`` and ``IQC_DISCARDS`` in E and E+1. Eight swaps of
       sets solved from windows of 2^14 frames have ``IRQ_STATUS``,
       ``IQC_SWAPS`` and ``IQC_STATUS`` bit 0 each read in E and E+1, and
       the last marker is out of order, so its swap must show one cycle
       before its sequence error. A read set up in E must not show the
       event and one set up in E+1 must. A write of one to the event's bit
       is set up in E-1, E and E+1 and at further offsets for the sequence
       error and the discard, and the bit must stay set exactly when the
       event falls in or after that setup cycle. ``irq_o`` is compared in
       every cycle around the event with the status bit of the cycle
       before, with only that bit enabled (and ``IQC_SEQ`` for the marker
       out of order), so it must rise in E+2.
       Every expected cycle comes from the cycles of the sample and of the
       write, never from ``irq_o``
   * - ``top_ring_limits``
     - at proof size, a four-record ring at 0xffffffc0 that wraps to
       address 0, ``RING_LOG`` 15 with ``RING_RD`` 0x8000 and 0x8001, the
       ring moved and resized while records wait unread in it, every
       register but ``TAB_DATA`` read over and over while eight requests
       run,
       ``STATUS``, ``RING_WR`` and ``DONE`` between WLAST and a write
       response held 600 cycles, ``QUEUE_EN`` cleared with the queue full
       (the queued requests still run), EXOKAY on a row beat and on a
       record, which must act as SLVERR does, and a reset pulse that no
       clock edge samples, with requests queued, in the lanes and a record
       held by WREADY, then requests after it bit for bit, and a reset
       falling in the access phase of a ``REQ_ADDR``, ``TAB_DATA`` and
       ``REQ_PUSH`` write, decided again after the reset: the first two
       complete without PSLVERR and take effect, the push is refused, and
       each effect must agree with its response. Reads are decided again
       too, so ``IQC_CTRL`` and ``RING_BASE`` read across a reset must
       return their reset values, and a ``TAB_DATA`` read with ``TAB_ADDR``
       at a steering word must return calibration word 0 as 1 + 0i and
       leave the index at 1. A ``TAB_DATA`` read that is the first transfer
       after a reset must return 1 + 0i as well, with three wait states when
       its setup phase fell in reset and two when it came in the first cycle
       out of reset
   * - ``top_ring_counters``
     - at proof size, 65,552 requests from one reset, so that the record
       count and the tags pass 2^16. A ring of 2^15 records with
       ``RING_RD`` at 0 must stop with exactly 32,768 records written, and
       with ``RING_RD`` at 0x8000 with exactly 65,536, where ``RING_WR``
       reads 0 and n - ``RING_RD`` modulo 2^16 is 2^15 again. ``STATUS``
       and ``REQ_TAG`` are read at each stop, ``RING_RD`` at 0 releases the
       writer, and every record is compared with the model, with its
       address modulo the ring size and its tag modulo 2^16. The count
       cannot be shortened by a register, so the test runs about 21.5
       million cycles
   * - ``top_ring_rd_race``
     - at proof size, a one-record ring and a ``RING_RD`` write swept cycle
       by cycle across the cycle in which the writer checks for space,
       taken from a reference trial as the cycle before it offers the
       record, in trials that repeat cycle for cycle from reset. A write
       that takes the space away must hold the record exactly when its
       setup cycle is before the check, and a write that gives the space
       must let the record go in the reference cycle when its setup cycle
       is before the check and two cycles after its setup cycle otherwise.
       A held record must go two cycles after the setup cycle of the write
       that releases it (interface, Where requests meet)
   * - ``top_irq_masks``
     - at proof size, ``REQ_FLAGGED`` and ``WRITE_ERR`` from flagged
       records and records answered SLVERR, then ``IQC_REJECT``,
       ``IQC_OVERRUN`` and ``IQC_SWAP`` from two windows of 2^14 frames
       and a chirp marker. Each bit is masked, enabled alone, kept through
       writes of one to every other bit (``DONE`` among them), masked under
       every other enable and cleared by a write of one. The bench keeps
       ``IRQ_STATUS`` and ``IRQ_ENABLE`` as the interface defines them and
       compares ``irq_o`` with them in every cycle, while the windows arrive
       and while they are solved too. Because the cycle in which a solved
       set becomes pending is not specified, the bench keeps every state
       that the set's event allows in any cycle from the fifth after the
       window's last sample to 8,192 cycles after that, and drops each one
       that ``irq_o`` or an ``IRQ_STATUS`` read contradicts. ``irq_o``
       fails in a cycle where it matches none, and so does a set that is
       not pending by the end of that span. During each solve
       ``IRQ_STATUS`` reads alternate with ``IRQ_ENABLE`` writes that turn
       the solved bits and the others on and off, until the event's cycle
       is known and for eight pairs after it. The swap is timed from the
       marked sample on the ADC ports, so the line must rise in the third
       cycle after it
   * - ``top_axi_order``
     - at production size, a subordinate that takes a record's address
       only after all its data and one that takes data only after the
       address, into a four-record ring at 0xffffffc0 that wraps to address
       0, each of AR, R, AW, W and B held for 3,000 cycles where the
       block waits on it, a reset with a record's data taken and its
       address held, a memory that answers one cycle after AR and WLAST,
       with and without random gaps, and the latency of 16 requests behind
       a full queue
       with every write response 64 cycles after its WLAST, the limit of
       the specification's Latency bound, all records against the model.
       In every cycle out of reset the bench checks that neither the
       address nor the data of a record is offered before the write
       response of the record before it, that a record's AWVALID and its
       first WVALID rise in the same cycle, and that a W beat belongs to a
       record whose address is offered or accepted. After the reset the
       abandoned record must not be offered again. Burst shape, strobes,
       WLAST, stable payloads and the ports in reset are checked by the
       protocol checker of every top-level test, and each record's address
       and both beats by the record monitor. The interface fixes BREADY
       only in reset, so nothing more is checked of it
   * - ``top_table_reset``
     - at production size, both tables loaded with distinct words and a
       reset falling 30 ps before the edge that ends the first access cycle
       of a ``TAB_DATA`` write to steering word 1,234 (bank 4), to steering
       word 1,957 (every bank bit set) and to calibration word 45. From the
       fall to that edge the address and data pins of every steering bank
       must hold and their enables must not rise, which the bench watches
       at the RAM instances. After the reset every steering word but the
       one written must read as loaded, that word may hold any value, and
       every calibration word must read 1 + 0i except word 0, which the
       transfer, decided again after the reset, writes without PSLVERR.
       A zero-delay simulation clears a register's bits at once, so only
       the pin check can see a reset that clears address bits before the
       enable
   * - ``top_steer_read_reset``
     - at production size, the steering table loaded with distinct words,
       a catalog request pushed and a reset falling 30 ps before the edge
       that ends its 1st, 200th and 256th (last) steering read cycle of
       the substitution, each after a fresh reset and request. The bench
       requires a steering bank enabled for a read in that cycle. From the
       fall to that edge the address and data pins of every steering bank
       must hold and their enables must not rise, and after the reset every
       steering word must read as loaded
   * - ``top_rule_row_wrap``
     - at production size, rows at 0xffffffc0 and 0xffffff80, whose later
       bursts continue at address 0, a row that ends at the top of the
       address space and one at address 0, each alone. Every read burst
       must be at the row address plus 64 bytes per burst modulo 2^32, and
       every record must be the model's
   * - ``top_rule_window_restart``
     - at proof size, with estimation and correction on, a window in
       progress broken by a sequence error that a channel 0 sample raises,
       followed by the first window of ``iqc_race_samples.txt``. The set
       must be the model's set 0 of ``iqc_race_sets.txt``, so the new window
       starts at that sample. A chirp marker on a later channel 0 sample
       that is again out of order must swap the set in, and that sample and
       the later ones must be corrected with it. Beats, counters, reasons,
       status bits and active coefficients are checked
   * - ``top_rule_saturation``
     - at proof size, the ``iqc_seq`` stream against the model, then
       full-scale samples on every channel under the model's coefficients
       of its last checkpoint, with DC offsets of both signs. dI and yQ
       leave the 16-bit range on both sides, and some yQ differ when dI is
       saturated first, which the bench counts from the model's
       coefficients. Every beat must follow the correction formula with
       exact 17-bit differences
   * - ``top_rule_solver_busy``
     - at proof size, the first window of ``iqc_race_samples.txt`` (2^14
       frames) eight times from reset, so that every run solves it in the
       same cycles. The first two runs read ``IQC_STATUS`` back to back
       from eight cycles before the last sample L until the set is pending,
       one cycle apart, and the last setup cycle whose read shows bit 1 is
       the cycle E in which the set becomes pending (interface,
       Interrupts). Reads set up before L+5 must show neither bit, later
       ones up to E bit 1 alone and those from E+1 bit 0 alone, with E
       within 8,192 cycles of L. The other six runs read ``IRQ_STATUS``,
       ``IQC_REJECT0`` and ``IQC_REJECT1`` in planned cycles, so that each
       is read in every cycle from E-1 to E+4. Each must hold its old value
       up to E and show ``IQC_SOLVED``, ``IQC_REJECT`` and the model's
       reasons from E+1, and ``irq_o``, with only ``IQC_SOLVED`` enabled,
       must rise in E+2 in every run
   * - ``top_rule_solved_clear``
     - at proof size, the two windows of ``iqc_race_samples.txt`` from
       reset, so that the second set overruns the first. Two probe runs
       read ``IQC_STATUS`` back to back around both solves, one cycle apart,
       and each solve's event cycle is the last one whose reads show bit 1
       set, which ``irq_o`` must confirm in both runs. Then a write of one
       to ``IQC_SOLVED`` and ``IQC_REJECT`` is set up from three cycles
       before to three after the first set's event, and in the runs from
       one cycle before to one after, so is a write of one to
       ``IQC_SOLVED``, ``IQC_REJECT`` and ``IQC_OVERRUN`` against the
       second set's event and a write of one to ``IQC_SWAP`` against the
       cycle after the chirp-marked channel 0 sample that swaps the second
       set in. Each bit must stay set exactly when its event is in or after
       the setup cycle of the write, and ``irq_o`` must rise two cycles
       after the event in every run
   * - ``top_rule_peak_ties``
     - at proof size, nine requests of ``host_ties`` whose denominators tie,
       each alone with its own steering table. A zero row, whose pivots all
       clamp to the floor, and an impulse row, whose covariance is a
       multiple of the identity, give every angle the same denominator. The
       other rows give flat minima at both edges and inside, a plateau on a
       falling slope, four equal peaks, two pairs of equal peaks, two zero
       denominators with the power +infinity, equal denominators on both
       sides of a NaN, and a real tone whose conjugate steering vectors
       give two equal peaks. Every record must equal the model's bit for
       bit, with and without backpressure, and carry the peaks, count and
       equal powers that the peak rule gives, which the bench holds apart
       from the model. The generator stops unless the model's peaks are
       those of each case and a second reading of the rule agrees
   * - ``top_rule_reject_pair``
     - at proof size, the two windows of ``iqc_race_samples.txt`` four
       times from reset, with ``IQC_REJECT0`` and ``IQC_REJECT1`` read back
       to back in turn from eight cycles before each window's last sample
       until the set is pending, one cycle later in each run. Every field
       of both registers changes from the first set to the second. A read
       set up at or before the cycle of the solve, which ``irq_o`` gives,
       must return the old value of its register and a later one the
       model's new value, so the later read of a pair is never the older.
       Both registers must be read in every cycle from the one before the
       solve to two after it, with pairs split across the change in both
       orders, and each set must become pending in the same cycle of every
       run

Every design that ``make pnr`` lays out is simulated at its layout
defines: ``hk_iqc`` by ``iqc_two``, ``hk_cfma`` by ``cfma_one``, ``hk_cov``
by ``cov_sub8``, ``hk_chol_factor`` by ``chol_sub8``, ``hk_chol_subst`` by
``chol_subst``, ``hk_chol`` at the proof size by ``chol_proof``, and the
units laid out at production size by their own unit tests. The layout-size
vectors come from the same generators at that size, and the generators of
``cov`` and ``chol`` stop when the model disagrees with any case.

The top-level programs of one size are built once. ``hk_tb_production``
and ``hk_tb_proof_size`` in ``dv/tb/top/`` each hold the testbench
environment and every program of their size, and ``+test=NAME`` picks the
program that runs. Each test has its own log and coverage file in
``build/tb_NAME`` and its exit status in ``build/results``. ``top_proof`` also binds the whole-top properties, so it
keeps a build of its own.

The synthesized netlists are tested in Icarus from unknown state, as the
Hakea-RSP implementation describes under Gate-level simulation.

The generator of ``host_arith`` checks on the model's intermediate values
that each request of ``top_arith.txt`` meets the corners its ``expect``
lines name, so a change of the model or of a case that loses a corner stops
``make vectors``. It also checks that the record changes when any
calibrated part that rounds up to a normal number is taken one step lower,
so the test sees each of those roundings. The sign of an exact zero does
not reach the record, because every later sum that takes it has a nonzero
term, so only the model's own check shows that the cancellations give +0.

Gate-level unknowns
-------------------

On the RTL before 03fbe9b the two-channel netlist of the proof-size top
(``two_stream``) gave unknown corrected beats in ``iqc_gates_two`` after the
first coefficient swap. We traced the first unknown value that reached a
result to the first frame of the first window, about 130 cycles after reset.
The read register of the moment store (``rdata_q`` of ``hk_ram_1r1w`` in
``hk_iqc_moments``) still holds its power-up value in that frame, and the
RTL replaces it with zero while ``accum_first_q`` is set. Synthesis did not
apply that select before the fanout of bit 133 of the register, which is bit
33 of ``s_ii``. In the netlist the flop ``u_moments.u_store.rdata_o[133]``
reaches the ``AO22x1`` cell ``_25337_`` twice, through the ``OR3x1`` cell
``_25333_`` and the ``NAND2x1`` cell ``_25336_``. In the first frame the
other inputs of those two cells are constant, and the second product of the
``AO22x1`` is the register bit ANDed with its own inverse. The cell output
(net ``_03541_``, bit 133 of the new sums) is 0 for both values of the bit,
as in the RTL, but the gate primitives of the cell models give an unknown.
The store took that unknown into the words of both channels, every later
frame read it back and carried it into the upper bits of ``s_ii``, and the
first solution and the coefficients that swapped in at the next chirp marker
came out unknown. This was pessimism of the four-state simulation and not a
dependence on the power-up state.

We checked this on the same netlist outside ``make gates``, with a probe
module of our own beside the unchanged bench and cell models. It drives the
D pins of chosen flops with random two-state values around the first clock
edge in reset and then releases them. With the 218 read register flops so
given two-state values, and every other flop left unknown, the stream
matched the model through the swap (41,123 checks, no error). A second run
with other random values in those flops, and with every data register of the
solver also two-state, passed as well. In the first run the solver's data
registers started unknown and both solutions were still known, so we found
no unknown of theirs that reaches a result in this stream. The probe module
is not kept in the repository.

Commit 03fbe9b adds the parameter ``RESET_READ_DATA`` to ``hk_ram_1r1w`` and
sets it in ``hk_iqc_moments``, so reset clears the read register and the
first frame adds known zeros. The same commit also resets the data registers
of ``hk_sfu_solver``, ``hk_sfu_mul`` and ``hk_sfu_round``, about 1,470
flops, which the trace had suspected but the runs above do not show to be
needed. The instance and net names are those of that one synthesis.

Coverage
--------

``make test`` builds every testbench with Verilator's ``--coverage-line``
and ``--coverage-user`` and leaves one ``coverage.dat`` per test in its
own folder, so the same build and the same run on the same fixed seeds
serve both targets. ``make coverage`` runs ``scripts/coverage.py``, which
merges the files of the tests that passed with ``verilator_coverage
--write``, writes annotated sources to ``build/coverage/annotated`` and the
missed points to ``build/coverage/missed.txt``, and prints lines and
branches per unit and for the whole of ``rtl/``. A test whose data is
missing, or older than a file of its file list, its options, the vector
files or ``scripts/run_test.sh``, is run again first. A line of a test's
file or of the merged file that is neither a comment nor a coverage point
fails the target. The data of a failing test is left out, and a failing test that
``dv/tb/tests.list`` does not mark ``known`` fails the target. Only points in
``rtl/`` count. The target is 90 % of lines and 90 %
of branches over ``rtl/``, and the target fails when either is below.

What is counted
~~~~~~~~~~~~~~~

Verilator 5.052 with ``--coverage-line`` puts a counter on every statement
block of procedural code (``always``, ``initial``, functions and tasks), on
every arm of an ``if`` and of a ``case``, and on both arms of every ``?:``
in procedural code and continuous assignments. Some arms are reported with
the type ``line`` and some with ``branch``, so the script does not use
Verilator's own two totals but counts as follows.

.. list-table::
   :header-rows: 1

   * - Measure
     - Counted
     - Hit when
   * - line
     - each source line of ``rtl/`` that a counter's line range names, once
     - every counter whose range names the line counted at least once
   * - branch
     - each arm of an ``if``, including the implied ``else`` of an ``if``
       without one, each item of a ``case`` including ``default``, and each
       arm of a ``?:``
     - its counter counted at least once

Counts of every instance and every test are added, so a point is hit when
any instance in any test reached it. A ``case`` without ``default`` has no
counter for the values it leaves out. Declarations and continuous
assignments without ``?:`` carry no counter. Code that no build elaborates
(a ``generate`` branch for other parameters, or the ``HK_SYNTH_MACROS``
branch of the RAM wrappers) has no counters and is not seen at all.
Expression, toggle and state machine coverage are not measured.

Counts include what Verilator evaluates at time zero on the random
power-up values, before reset takes effect, although every bench asserts
reset before its first clock edge. Three branch arms are reached only so:
the ``default`` arms of the state decoders of ``hk_cov`` (covariance state),
``hk_sfu_round`` and ``hk_sfu_solver``, which decode state codes that no
state reaches after reset. They are neither tested nor excluded. With every
count made at time zero dropped, 2,532 of 2,600 lines and 1,043 of 1,046
branches remained at 63cde90 (counted on copies of the coverage data, which
no make target does, and not repeated for the present totals). The other
lines so dropped are hit alike from every power-up state, logic evaluated
once at time zero.

Verilator 5.052 miscounts functions that use ``return``. An ``if`` arm whose
body ends in ``return`` gets a counter that stays at zero however often the
arm runs, and other statements and arms of such a function often get no counter at all.
A small function called twenty times shows it. Those arms are listed as
``uncounted`` exclusions, and the rest of such a function is not measured.
There are ten such arms, in ``hk_f32_to_f16`` and ``hk_f16_to_f32`` of
``hk_pkg``, ``saturate`` of ``hk_iqc``, ``split_remainder`` and
``remainder_value`` of ``hk_chol_factor`` and ``jam_shift`` of
``hk_sfu_solver``.

Exclusions
~~~~~~~~~~

Every exclusion is one line of ``dv/coverage/exclusions.tsv`` with six
tab-separated fields: the file, an anchor text that must occur on exactly
one line of it, the end of the range (a line count, or a text that ends it
at the next line holding it), the arms it takes (``all`` or Verilator's arm
names such as ``if``, ``else`` or ``case``), the kind and the reason. A
counter is left out when all the lines it names lie in the range and its arm
is one of those taken. The RTL carries no coverage pragma.

.. list-table::
   :header-rows: 1

   * - Kind
     - Code
     - Counters
   * - ``checker``
     - ghost state under ``ifndef SYNTHESIS`` that only assertions and cover
       points read
     - may be hit
   * - ``forced``
     - guards kept on a value that feeds the design but that no input
       reaches, tested only by forcing a register in a unit test (the
       solver's check of a nonfinite ``rsqrt(D)``)
     - may be hit
   * - ``elaboration``
     - constant functions that compute parameter tables
     - must read zero
   * - ``unreachable``
     - arms that the design's own rules never reach, such as the
       ``default`` of a case that lists every state
     - must read zero
   * - ``uncounted``
     - arms that Verilator cannot count (below)
     - must read zero

A counter of the last three kinds that was hit makes the target fail,
because its reason would then be wrong. The target also fails when an
anchor is not found exactly once, when an exclusion takes no counter and
when the exclusions take every counter of a file.

The ``default`` of a next-state case in combinational logic counts as hit,
because the state register holds a random value before the first reset. The
corrector solver's guard on D is not excluded, because a D that is zero or
negative reaches it. Its guard on a nonfinite ``rsqrt(D)`` is the one
``forced`` exclusion, because a D that passed the first guard always has a
finite positive root. The ``sfu`` unit test forces the solver's D and root
registers to reach both reject arms.

Cover points
~~~~~~~~~~~~

The units state their cover points with ``HK_COVER``, which becomes a
``cover property`` in simulation. Verilator counts them with
``--coverage-user``, as it does the bins of a ``covergroup``. ``make
coverage`` prints every cover point found in the data with its hit count,
and fails when a point of the table below is not in the data, when a point
in the data is not in the table or has no label, and when a point has no
hits. A point without hits passes only when the known issues of
the README have a line that begins ``Cover point`` and names it in
backquotes, followed by the reason. A point so named that is hit fails too,
so that the list stays true.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Unit
     - Feature or corner
   * - ``CfmaSubnormalOperand``
     - ``hk_cfma``
     - a lane multiplicand is a binary16 subnormal
   * - ``CfmaCancelZero``
     - ``hk_cfma``
     - a lane sum cancels exactly and gives +0
   * - ``CovStartOnRelease``
     - ``hk_cov``
     - a covariance starts in the cycle the lanes are released by the
       previous request
   * - ``CovScaleInvalid``
     - ``hk_cov``
     - the largest loaded diagonal is not finite and positive
       (``scale_invalid``)
   * - ``CovLaneNan``
     - ``hk_cov``
     - a covariance lane operation returns NaN (row with NaN or infinity)
   * - ``CholPivotClamp``
     - ``hk_chol``
     - a pivot below ``2^-28``, nonpositive or NaN is clamped to the loading
       floor (``pivot_clamp``)
   * - ``SpecDenNan``
     - ``hk_spec``
     - a Capon denominator is NaN (``den_nan``)
   * - ``SpecFourPeaks``
     - ``hk_spec``
     - a spectrum has four or more peaks, so all peak slots are used
   * - ``SnapReadError``
     - ``hk_snap``
     - a row beat answers with a response other than OKAY (``read_error``)
   * - ``SnapRowNan``
     - ``hk_snap``
     - a calibrated row element has a NaN part (``row_nonfinite``)
   * - ``SnapRowInf``
     - ``hk_snap``
     - a calibrated row element has an infinite part (``row_nonfinite``)
   * - ``SnapCalSubnormalToNormal``
     - ``hk_snap``
     - a calibration sum below the binary16 normal range rounds up to a
       normal value
   * - ``CtlQueueFullPush``
     - ``hk_ctl``
     - a push is written while the request queue is full
   * - ``CtlPushRejected``
     - ``hk_ctl``
     - a push is refused with PSLVERR
   * - ``WriterRingFull``
     - ``hk_ctl``
     - a record waits because the host result ring is full
   * - ``WriterWriteError``
     - ``hk_ctl``
     - a record write answers with a response other than OKAY
   * - ``IqcSequenceError``
     - ``hk_iqc``
     - a sample arrives on a channel other than the expected one
   * - ``IqcDiscard``
     - ``hk_iqc``
     - a sample reaches the output stage while the previous beat is held
       and is discarded
   * - ``IqcRejectZeroVariance``
     - ``hk_iqc``
     - the solver rejects a channel with ``REJ_ZERO_VAR``
   * - ``IqcRejectGain``
     - ``hk_iqc``
     - the solver rejects a channel with ``REJ_GAIN``
   * - ``IqcRejectDeterminant``
     - ``hk_iqc``
     - the solver rejects a channel with ``REJ_DET``
   * - ``IqcRejectPhase``
     - ``hk_iqc``
     - the solver rejects a channel with ``REJ_PHASE``
   * - ``IqcSwap``
     - ``hk_iqc``
     - a pending set moves to the active registers at a chirp marker
   * - ``IqcPendingNoChirp``
     - ``hk_iqc``
     - a set stays pending across channel 0 samples without a chirp marker
   * - ``IqcOverrun``
     - ``hk_iqc``
     - a set is solved while another is pending (sticky overrun)
   * - ``IqcSolveAtSwap``
     - ``hk_iqc``
     - a set is solved in the cycle of a swap, so it becomes pending after
       the older set has moved and is not an overrun
   * - ``IqcReplace``
     - ``hk_iqc``
     - a held output beat leaves in the cycle a new sample is loaded
   * - ``TopResetMidRequest``
     - top-level testbench
     - ``rst_ni`` falls while a request is queued or in flight, seen at the
       ports as an accepted ``REQ_PUSH`` write whose record has no write
       response yet (``top_reset`` also checks that each of its resets hits
       it)

Results
~~~~~~~

One ``.ci/run`` on a clean clone of commit a1c3c85 (``make test`` and
``make coverage`` of the 50 tests of ``dv/tb/tests.list`` on fixed seeds,
with the exclusions of ``dv/coverage/exclusions.tsv``) gave 2,663 of 2,663
lines and 1,060 of 1,060 branches over ``rtl/``, every unit at 100 %, and
hits on every one of the 28 cover points of the table, the fewest six for
``SnapCalSubnormalToNormal``. No test is marked ``known``. These are the
figures of the README.

The split by unit below was read from an earlier ``.ci/run`` of the same
kind at commit d4eb729, on the 48 tests of the list at that commit, and not
from the run at a1c3c85. Between the two commits the RTL of ``hk_ctl`` (the
register block), ``hk_chol``, ``hk_spec`` and ``hk_rsp`` changed, and the
files of the other rows and the exclusions did not.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``hk_ctl``
     - 269 of 269
     - 142 of 142
   * - ``hk_snap``
     - 329 of 329
     - 97 of 97
   * - ``hk_cov``
     - 391 of 391
     - 167 of 167
   * - ``hk_cfma``
     - 189 of 189
     - 58 of 58
   * - ``hk_chol``
     - 431 of 431
     - 162 of 162
   * - ``hk_spec``
     - 185 of 185
     - 82 of 82
   * - ``hk_sfu``
     - 535 of 535
     - 224 of 224
   * - ``hk_iqc``
     - 200 of 200
     - 76 of 76
   * - ``hk_rsp`` (the row wait checker)
     - 7 of 7
     - 4 of 4
   * - shared files (``hk_pkg``, RAM wrappers, ``hk_fp_round``,
       ``hk_rst_sync``)
     - 117 of 117
     - 44 of 44
   * - ``rtl/`` at d4eb729
     - 2,653 of 2,653 (100 %)
     - 1,056 of 1,056 (100 %)

In the run at d4eb729 the fewest hits were six for
``SnapCalSubnormalToNormal``, nine for ``IqcSolveAtSwap`` and 34 for
``IqcOverrun``.

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line faults on lines drawn once by
``scripts/mutants.py`` across the units, half in control logic, each with its
old text, new text and the test that must catch it. The lines were drawn by a
fixed-seed shuffle of the candidate lines, and each fault is picked from a
fixed list of operators. ``make mutants`` runs each test of the table on an
unmodified copy, and applies every row to a copy and runs its test once
that test has passed unmodified. A test that fails unmodified fails the run,
and its rows are not run. A row counts as killed only when its test
built, ran and logged a failing check, a failed assertion or the bench's
cycle watchdog. A build error, a wall-clock time-out or a failure without
such a line is reported as not killed and fails the run. ``make mutants``
also fails on a row that does not build or whose line is gone from the RTL.
We then move that row by hand to ``removed.tsv`` with the reason, and later
draws only add rows. A surviving row is either proved equivalent
with eqy (``equivalent.tsv``) or waived with its reason (``waivers.tsv``, at
most two).

The table holds 30 rows, 15 of them in control logic, on all eight units.
``removed.tsv`` holds three rows of earlier draws, two that do not build and
one whose line is gone. Row 22 is listed as equivalent, and rows 1 and 10 are
waived.

Design review fixes
~~~~~~~~~~~~~~~~~~~

Outside the drawn table, we undid the fixes of the design review that live
in the RTL, one at a time on a copy of the design at 3570796, and ran the
tests that each row names with ``scripts/run_test.sh`` (seed 1, coverage
counters off). These were deliberate faults in copies and never entered the
design. Every test first passed on an unmodified copy, and a revert counted
as caught only when its log held a failing check, a failed assertion or the
watchdog, as for the mutants.

Fifteen reverts ran and one did not build. Every test run against the moment
scaling, the fetch gate, the credit return, the staged-address and
queue-enable bits, the stream hold and the window discard caught it. The
fetch gate, the credits and the staged-address reset were caught first by
the design's own assertions. With assertion checking off at run time
(``+verilator+noassert``) the testbench checks caught them as well, with a
worst latency of 7,284 cycles and with four or more requests leaving a
blocked queue where the credits allow three.

A window size taken at the window end, or by the solver at its own start,
passes ``iqc_top_w18``, because that run writes the new ``W`` only after the
solver has taken it. Both fail ``iqc_top_corners``, which changes ``W`` in
mid-window. The ``iqc`` case that writes ``W`` 0 to 6 cycles after the last
sample of a window was added after these runs and was not run against the
reverts. The issue periods of fault 3 do not build when reverted, because
``hk_cov`` and ``hk_chol_chains`` refuse them at elaboration. With the
``hk_cov`` check removed, ``top_proof`` caught the shorter covariance period
at time zero. The mirror-pair schedule of fault 4, the split of fault 6 and
the stage count of fault 10 have no small revert and were not undone. For
fault 4 we ran a mirror step that writes only one of its two elements
instead, and ``cov`` caught it.

Vector files
------------

``gen_vectors.py`` writes every file into one folder. Record, row, table,
checkpoint, channel-select and cycle numbers, counts, opcodes and ``W`` are
decimal. Every other field (addresses, offsets, data, binary16 and binary32
codes, sums, flags) is hexadecimal without a prefix. Fields are separated by
one space. In scripts and record
files ``#`` starts a comment that runs to the end of the line. A ``.hex``
file holds one 32-bit word per line for ``$readmemh``. ``manifest.txt`` lists
every file with its line count and the size parameters.

With ``--proof-size`` the request-path files are written at the proof-size
parameters. The corrector does not depend on those parameters, so no stream
files are written then and the production ones apply.

Host scripts
~~~~~~~~~~~~

``host_accept.txt`` pushes the 500 precision trials in order into a
512-record ring. ``host_arith.txt`` (proof size only) pushes the requests
of ``dv/tests/cases/top_arith.txt`` one at a time, each with its own
calibration and steering tables. ``host_directed.txt`` covers reset values,
unmapped and read-only accesses, table index checks, refused pushes, table and ring
accesses while busy, the corner rows, a full ring, a write error, a full
queue and a push that straddles a reset. ``host_ties.txt`` (proof size
only) pushes the tie cases of ``top_rule_peak_ties`` one at a time, each with
its own steering table. A script starts right after reset
with an empty memory and an undefined steering table. Each script ``NAME``
comes with ``NAME_rows.hex``, ``NAME_cal.hex`` and ``NAME_steer.hex`` (the
tables it loads, ``HK_ROW_LEN`` words per row or calibration table and
``HK_ANGLES * HK_SUB_LEN`` words per steering table) and with
``NAME_records.txt``.

.. list-table::
   :header-rows: 1

   * - Line
     - Action of the testbench
   * - ``W off data err``
     - APB write of ``data`` to byte offset ``off`` with every strobe set,
       PSLVERR must equal ``err``
   * - ``R off data mask err``
     - APB read of ``off``, ``PRDATA & mask`` must equal ``data`` and
       PSLVERR must equal ``err``
   * - ``T sel k``
     - write ``TAB_ADDR = sel << 16``, then every word of table ``k`` of
       the calibration (``sel`` 0) or steering (``sel`` 1) file to
       ``TAB_DATA`` in order, each without PSLVERR
   * - ``M addr k beat``
     - place row ``k`` in the memory at byte address ``addr``, element
       ``i`` at ``addr + 4i``; unless ``beat`` is ``ff``, the read beat of
       that index within the row answers SLVERR with its data
   * - ``SPACE``
     - poll ``STATUS`` until bits 7:0 are below ``HK_QUEUE_DEPTH``
   * - ``WAITQ n``
     - poll ``STATUS`` until bits 7:0 equal ``n``
   * - ``WAITREC n``
     - wait until ``n`` records written since the last reset have had their
       write response
   * - ``BERR n``
     - answer the write of record ``n`` (counted from 0 at reset) with
       SLVERR
   * - ``RST``
     - reset the block and the AXI memory, then wait for the internal reset
       to end; nothing is outstanding at this point

The full-queue case relies on the fetch and credit rules of the
specification. With a one-record ring and the read index not advanced, the
first request is written, the second holds its record, the third holds the
other credit and the fourth waits for the lanes with its row fetched. So four
requests leave the queue and ``WAITQ`` expects ``HK_QUEUE_DEPTH`` after
``HK_QUEUE_DEPTH + 4`` pushes.

A record line is ``n addr record``. It gives the ``n``-th record since reset
at byte address ``addr``, as 64 digits of the 256-bit record, most
significant first. The first write beat is the low 128 bits (the last 32
digits). The lines are in write order and every record is expected exactly
once.

Unit vectors
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - File
     - Line
   * - ``lane.txt``
     - ``opc x y e result status``, with ``opc`` the ``lane_opc_e`` value,
       complex binary16 ``x`` and ``y`` (8 digits, real part low), complex
       binary32 ``e`` and ``result`` (16 digits, real part low) and
       ``status`` as ``{nan, invalid}``
   * - ``sfu.txt``
     - ``op x result``, ``op`` 0 for ``RECIP`` and 1 for ``RSQRT``
   * - ``cal.txt``
     - ``u g x``, a row element, its coefficient and the calibrated element
   * - ``peaks.txt``
     - ``e d[0] .. d[A-1] den_nan count angle[0..3] power[0..3]``, with
       ``e`` as 16 bits, for the peak rule and the power rescale
   * - ``iqc_solver.txt``
     - ``W S_I S_Q S_II S_QQ S_IQ reason c_iq c_qq dc_i dc_q``, sums as
       two's complement of 34 and 50 bits, coefficients of 18 bits and
       offsets of 16 bits; a rejected channel has zero coefficients
   * - ``req_trace.txt``
     - intermediate values of every corner row, in blocks from ``REQ k
       label`` to ``END``: calibration table ``CAL c``, ``READ_ERROR``,
       ``LAMBDA``, calibrated elements ``X i x``, raw
       covariance ``R m n value``, ``DIAG m d``, ``TRACE T``, ``LOAD Ld``,
       ``LARGEST G``, ``EXP e`` (16 bits), ``FLOOR Fl``, normalized matrix
       ``AN m n value``, ``PIVOT j p r rh rl``, factor ``U j n value``,
       denominators ``D a d``, ``FLAGS`` and ``RECORD``; row ``k`` and the
       tables are in ``req_trace_rows.hex``, ``req_trace_cal.hex`` (the
       calibration tables of the directed script) and
       ``req_trace_steer.hex``

Corrector streams
~~~~~~~~~~~~~~~~~

``iqc_main_in.txt`` is replayed one ``D`` line per clock cycle. The cycle
number of a line is its index among the ``D`` lines, from 0. The other lines
pause the replay, and the generator puts eight idle cycles with the sink
ready before each of them, so the pipeline is empty during a pause.

.. list-table::
   :header-rows: 1

   * - Line
     - Action of the testbench
   * - ``D v ch i q chirp ready``
     - drive ``adc_valid_i``, ``adc_channel_i``, ``adc_i_i``, ``adc_q_i``,
       ``adc_chirp_i`` and ``m_axis_tready_i`` for one cycle
   * - ``C word err``
     - write ``IQC_CTRL``, PSLVERR must equal ``err``
   * - ``R k``
     - check every line of ``iqc_main_regs.txt`` with checkpoint ``k``
   * - ``RST``
     - reset the block

``iqc_main_out.txt`` lists every accepted beat in order as ``cycle tdata
tuser``, where ``cycle`` is the replay cycle of the handshake. A sample in
cycle ``t`` is offered from cycle ``t+4``. ``iqc_main_regs.txt`` has lines
``k off sel value mask``. For ``IQC_CIQ``, ``IQC_CQQ`` and ``IQC_DC`` the
testbench first writes ``sel`` to ``IQC_COEF_SEL``. The read value masked by
``mask`` must equal ``value``. The corrector bits of ``IRQ_STATUS`` are
compared, so the testbench must not clear them during the run.

An ``A word err`` line writes ``IQC_CTRL`` without pausing the replay. The
write's setup cycle is the cycle of the next ``D`` line, so the write applies
from that line's sample, and ``PSLVERR`` must equal ``err``. The testbench
checks that setup cycle at the ports, so a write that the bus could not
start in time fails. Such lines are at least four ``D`` lines apart and
never follow a pause directly.

The run solves three windows of 2^14 frames with rejections of every kind,
restarts a window after a sequence error, changes ``WLOG`` mid-window,
discards a window by clearing the estimation enable, misses chirp markers
while a set is pending (overrun), stalls the sink, and ends with a reset in
mid-window. ``--iqc-acceptance`` adds ``iqc_accept_*`` files in the same
format for the 2^16-sample image-rejection case.
``dv/tb/gen_top_vectors.py`` writes ``iqc_w18_*``, ``iqc_seq_*``,
``iqc_reject_*``, ``iqc_ctrl_*`` and ``iqc_share_*`` in the same format, and for ``iqc_top_race`` the samples of two windows
(``iqc_race_samples.txt``) and the sets the solver gives for them
(``iqc_race_sets.txt``).

Formal proofs
-------------

We prove the ordering, ownership, nothing-lost and bounded-time properties of
the block with SymbiYosys at the proof size (``HK_PROOF_SIZE``: four-element
subarrays, two lanes, eight angles). Each proof is one file
``dv/formal/NAME.sby`` and a harness ``dv/formal/fv_UNIT.sv`` that
instantiates a single unit next to its property module
``dv/formal/fv_UNIT_check.sv``, assumes reset in the first cycle and drives
the unit's free inputs. One proof, ``top_order``, takes the whole of
``hk_rsp`` instead (see Whole-top proof below). The property module has
inputs only. It holds the ghost logic, the properties and the inductive
strengthening, and the same module is bound into the testbenches (see Proof
properties in simulation below). Yosys reads the sources with
``read_slang -DHK_FORMAL -DHK_PROOF_SIZE``, or without the size define for
``chol_production``, so the units' one-expression
``HK_PROVE`` lines are proved together with the property modules, while
``HK_ASSERT`` stays with simulation. ``make formal`` runs ``scripts/run_formal.sh``, which starts as many
proofs at once as there are cores (``FORMAL_JOBS``, work folders in the build folder), deepest
first, prints one line per proof with its engine and bound and ends with ``N passed, N failed, N
known``. A
proof that ends undecided or with an error is counted as failed. A bounded
proof (``mode bmc``) must state the depth it needs in a line ``# required
depth N`` of its file, and it is counted as failed when it has none or its
depth is below it.

An input that the harness does not drive is free in every cycle, so operand
values, table words, window elements, solver outputs and special-function
results take any value. Where a unit relies on a neighbour, the property
module states the neighbour's rule with ``FV_ENV`` (``dv/formal/fv_env.svh``),
which is an assumption in the proof and an assertion in simulation, and the
table below says which proof covers that rule. Every property is written in
the one-expression form of ``HK_PROVE``, which both tools check. The proofs
by k-induction carry strengthening assertions that tie the ghost state to the
unit's own registers. They are proved like the others and must follow when
the registers are renamed. Those of the property modules run in simulation
too, where the module reads the registers through its ports. ``FlightCount``
of the ``cov_order`` harness and the 44 of the whole-top harness run in the
proofs only.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit
     - Property
     - Engine
     - Bound
     - Time
   * - ``cfma_latency``
     - ``hk_cfma``
     - On every lane, a result is valid exactly six cycles after an issue and
       at no other time, with the owner and destination of that issue.
       Operands and opcodes are free, so every operand class is covered. The
       unit's ``FixedLatency`` is included.
     - abc pdr
     - unbounded
     - 7 s
   * - ``iqc_swap``
     - ``hk_iqc``
     - A port-level model of one channel, chosen freely and held: the
       coefficients on ``coef_o`` change only at the end of a cycle in which a
       chirp-marked channel 0 sample is in the input register, and then
       become the pending set if the solver accepted that channel.
       ``pending_o`` follows the model. The solved, rejected, overrun and
       swapped event bits leave in the cycle that changes the sets
       (``SolvedEvent``, ``RejectedEvent``, ``OverrunEvent``, ``SwapEvent``).
       The solver side is free. The unit's ``ActiveSetOnlyAtChirp`` is
       included, and so is ``ExpectedChannelBuilt``, which cannot fail at
       the 16 channels of the proof size.
     - smtbmc yices
     - unbounded, k-induction depth 3
     - 67 s
   * - ``cov_order``
     - ``hk_cov``
     - Accumulation order of one freely chosen element (below).
     - smtbmc yices
     - unbounded, k-induction depth 10
     - 30 s
   * - ``ctl_queue``
     - ``hk_ctl``
     - Request order over APB (below).
     - smtbmc yices
     - unbounded, k-induction depth 6
     - 133 s
   * - ``cov_timing``
     - ``hk_cov``
     - ``chol_start_o`` comes exactly ``HK_COV_CYCLES + HK_FB_CYCLES`` after
       ``lane_start_o`` and at no other time. A covariance starts exactly
       when a row is offered, a credit is free and the lanes are idle or
       released in that cycle, with row take, credit take and lane start in
       one cycle. The context handed to ``hk_chol`` is the one taken with the
       row.
     - abc pdr
     - unbounded
     - 191 s
   * - ``chol_timing``
     - ``hk_chol``
     - ``lanes_release_o`` comes exactly ``HK_CHOL_CYCLES + HK_SUB_ISSUE``
       and ``den_last_o`` exactly ``HK_CHOL_CYCLES + HK_SUB_CYCLES`` after
       ``chol_start_i``. The denominators are valid in the ``C`` cycles
       ending with ``den_last_o``, with chains in order, and carry the
       hand-over context. ``lane_left_o`` is ``HK_LANE_WORK + 1 - t`` in
       cycle ``t`` after ``lane_start_i`` and zero from the cycle after the
       release. Hand-over is assumed ``HK_COV_CYCLES + HK_FB_CYCLES`` after
       ``lane_start_i`` (``cov_timing``).
     - smtbmc yices
     - unbounded, k-induction depth 4
     - 5 s
   * - ``chol_production``
     - ``hk_chol``
     - The port rules of the factor store and the Z files (below), at the
       production size, where a Z file is read and written in one cycle.
       At the proof size its reads and writes never meet, so the address
       rule of the Z files is shown here only.
     - smtbmc yices
     - unbounded, k-induction depth 4
     - 8 s
   * - ``snap_timing``
     - ``hk_snap``
     - A pop happens only with a head, with ``lane_left_i`` at most
       ``HK_FETCH_LEAD``, and while no row is fetched or offered. The row
       is offered exactly ``HK_CAL_CYCLES`` after the R handshake of its last
       beat, with the popped request's tag, cell and ``lambda``. R beats
       answer accepted bursts with RLAST on each burst's last beat and are
       otherwise free in time, data and response.
     - abc pdr
     - unbounded
     - 33 s
   * - ``spec_timing``
     - ``hk_spec``
     - ``res_valid_o`` comes exactly ``HK_SPEC_CYCLES`` after
       ``den_last_i``, with the tag, cell and exponent of the last
       denominator's context. Denominators come as ``chol_timing`` shows
       them, at least one lane occupancy apart.
     - abc pdr
     - unbounded
     - 31 s
   * - ``writer_timing``
     - result writer of ``hk_ctl``
     - With AWREADY and WREADY high and the ring read index kept up with the
       write index, a record that reaches an idle writer has its WLAST
       handshake within ``HK_WRITE_CYCLES``, and its first beat is the low
       half of the record. Records leave in the order they came.
     - smtbmc yices
     - unbounded, k-induction depth 8
     - 20 s
   * - ``top_order``
     - ``hk_rsp``
     - Every accepted push gives exactly one record, records leave in push
       order, each record's WLAST comes within ``HK_LATENCY_BOUND`` of its
       row's last R beat, and while requests are outstanding a record leaves
       at least every ``PROGRESS_BOUND`` cycles (below).
     - smtbmc yices
     - unbounded, k-induction depth 8
     - 85 s

The times are wall-clock seconds of one ``make formal`` run at commit
b517a8d, with eight of the ten proofs of that commit in parallel on eight
cores shared with other jobs (load average about 11), 3 minutes 11 seconds
in all. They have not been measured since, so they predate the RAM port
rules in ``iqc_swap``, ``chol_timing`` and ``top_order`` and the cover
tasks. The time of
``chol_production`` is of a ``scripts/run_formal.sh`` run of the four proofs
that read the RAM port rules, on one core at a load average of about 15.

Cover tasks
~~~~~~~~~~~

An assumption that is too tight would let a proof pass on no behaviour at
all. Each harness therefore carries covers in a ``COVERS`` section, run by a
task ``NAME_cover.sby`` in ``mode cover`` that reads the same sources as its
proof, less the RAM port-rule modules, which add assertions only.
``scripts/run_formal.sh`` passes a cover task only when sby reaches
every cover within the task's depth, and fails a cover task without a depth
or one that reached no cover. Tasks whose covers lie hundreds of cycles deep
unroll the first steps without checking them (sby's ``skip``), so they show
that the covers can be reached, not their earliest step. In
``chol_timing_cover`` and ``spec_timing_deep_cover`` the skip ends at the
earliest step of the deepest cover, which the other covers of the task can
also reach by starting later, so the solver proves no step unreachable
before it; in ``top_order_deep_cover`` it ends at the earliest last
denominator. The three write the trace of a reached cover by simulating its witness
(sby's ``vcd_sim``), and ``chol_timing_cover`` maps the memories of
``hk_chol`` to registers (``memory_map``) before the model is written. In
one comparison at the earlier skip of step 325, run beside two layouts, the
mapping and the trace simulation together took the task from 16.6 to 6.6
minutes. The same mapping made the first unreachable step of
``top_order_deep_cover`` take 10 minutes, where an earlier run beside two
layouts took 1.4, so that task keeps its arrays.

.. list-table::
   :header-rows: 1

   * - Task
     - Covers
     - Depth
   * - ``cfma_latency_cover``
     - on each lane, products of zero, subnormal, normal, infinite and NaN
       operands, subnormal and infinite addends, invalid and NaN status, a
       Cholesky owner and back-to-back results
     - 12
   * - ``iqc_swap_cover``
     - solved, rejected, overrun and swap events, the watched channel's
       coefficients changing at a swap, a pending set held past a sample
       without marker, a stream beat
     - 12
   * - ``ctl_queue_cover``
     - push, pop, both in one cycle, the watched push popped, a full queue,
       a push refused when full, the queue wrapping
     - 30
   * - ``writer_timing_cover``
     - an idle record's WLAST, two records queued, a record behind a
       response, a B handshake, a third record
     - 20
   * - ``snap_timing_cover``
     - a pop at ``HK_FETCH_LEAD``, an error beat, a row offered and taken,
       a pop and the next row while a row is in use
     - 60
   * - ``spec_timing_cover`` and ``spec_timing_deep_cover``
     - a record with four peaks, the next burst at the closest spacing, a
       second record
     - 40, and 370 from step 363
   * - ``cov_order_cover``
     - a Cholesky result in flight, the watched element stored, the next
       request
     - 100
   * - ``cov_timing_cover``
     - a row refused without a credit, the hand-over, a start in the release
       cycle
     - 100
   * - ``chol_timing_cover``
     - the hand-over and first lane operation, the release and a start in
       its cycle, the last denominator, also beside the next covariance
     - 345 from step 338
   * - ``top_order_cover`` and ``top_order_deep_cover``
     - under the Latency bound's conditions, a push, a read address, a
       row's last beat, two requests outstanding, covariance and Cholesky
       starts, two rows in flight and the last denominator. The record
       ready and WLAST covers of the deep task are not reached within the
       900 s limit, and the task is marked known.
     - 140, and 420 from step 364

A task with a line ``# known: REASON`` counts as known only when the solver
ran without a tool error and stopped at the time limit, or returned FAIL for
unreached covers alone, and when the log shows every cover that a line
``# reaches: NAME ...`` of its file names. It fails the run once it passes,
so that the README's known issues stay true. ``top_order_deep_cover`` must
reach ``CoverTwoRowsInFlight`` and ``CoverLastDenominator`` in this way.

RAM port rules
~~~~~~~~~~~~~~

``hk_ram_1r1w`` states its port rules with ``HK_ASSERT``, which the proofs
do not see. ``dv/formal/fv_ram_check.sv`` states them again in the
``HK_PROVE`` form and is bound into every instance of the wrapper
(``fv_ram_bind.sv``): each read and each write address is below the depth,
and where the instance has ``READ_WHILE_WRITE`` off, no read takes the word
written in the same cycle (``ReadNotWritten``). ``chol_timing``,
``chol_production`` and ``top_order`` prove them for the factor store and the
Z files of ``hk_chol``, and ``iqc_swap`` for the sum store of the corrector.
The queue RAM of ``hk_ctl`` reads while writing by design. Induction on the
factor store needs the schedule of ``hk_chol`` tied to its cycle counter,
which ``fv_chol_ram_check.sv`` does in six strengthening assertions
(``PhaseCycle``, ``FactorFrame``, ``FactorDrain``, ``SubstActive``,
``SubstSteps``, ``FactorPointer``).

Accumulation order
~~~~~~~~~~~~~~~~~~

The ``cov_order`` harness gives ``hk_cov`` a free row window and a lane
stand-in that returns each operation six cycles after its issue with a free
result value. Cholesky-owned results with free contents are injected into
every lane cycle without a covariance result, and the Cholesky side reads and
writes the store freely while it owns it and releases the lanes at any time
after the hand-over. The averaging unit ``hk_cov_fb`` is cut, so its outputs
are free. The property module counts the window shifts since the row was
taken and keeps the window of the previous cycle, because an operation is
issued one cycle after its operands are read. For one element, chosen freely
among the ``E`` elements and held, we prove:

* the ``s``-th issue to the element in a request carries window elements
  ``s+m`` and ``s+n`` of the current row, opcode ``LOP_MACC`` and the
  covariance owner tag, and there are no more than ``S`` of them;
* its addend is +0 for ``s = 0`` and otherwise exactly the value that the
  lanes returned for issue ``s-1``, as the store gives it back;
* ``HK_COV_CYCLES - 1`` cycles after the start, in the cycle the averaging
  passes begin, exactly ``S`` issues were made, all ``S`` results came back
  and the element's store slot holds the last of them, except that the last
  result of slot ``P-1`` may arrive in that cycle and be written at its end
  (at production size a lane holds ``P`` elements, so this slot exists
  there);
* no lane issues to a slot that holds no element.

So each element's accumulations reach the store once per request and in
ascending snapshot order, whatever the results in flight of the previous
owner. Because the window and the results are free, a result that is lost,
repeated or read from the wrong slot shows as a wrong addend. One
strengthening assertion (``FlightCount``) stays in the harness, because it
names the stand-in's own pipeline: the stand-in holds an operation of the
watched element exactly while the property module counts it as issued and
not yet returned.

Request order
~~~~~~~~~~~~~

The ``ctl_queue`` harness drives APB as a master that keeps the protocol
(setup before access, stable signals until PREADY, PENABLE low after a
completed transfer, not required in the first cycle after reset, where a
transfer begun in reset may go on or be dropped) and pops at any time the
head is valid. A port-level model counts a push
when its REQ_PUSH write completes without PSLVERR and keeps the staged row
address from the last REQ_ADDR write that completed without PSLVERR. The
result writer is cut. We prove that an accepted push always finds an address
staged and the queue below ``HK_QUEUE_DEPTH``, that ``req_valid_o`` is high
whenever an accepted push has not been popped and is never high otherwise
(allowing for a push transfer still in progress), that the head always
carries the next tag in push order, and that the head of a freely chosen
push carries the staged address, cell and ``lambda`` written for it. The
tag counter is 16 bits wide and the model wraps with it.

A tag then travels with its request through every unit: ``snap_timing``
shows it on ``row_ctx_o``, ``cov_timing`` in the hand-over context,
``chol_timing`` in ``den_ctx_o``, ``spec_timing`` in the record and
``writer_timing`` in the first write beat. Each unit holds one request at a
time except the two buffers of ``hk_snap``, whose pop rule keeps only one row
fetched or offered, and the record FIFO of the writer, proved to keep order.
The whole-top proof ``top_order`` proves the order at the ports of
``hk_rsp`` with every unit in place.

Latency bound
~~~~~~~~~~~~~

The bound of the specification's Latency bound section is composed from the
phase proofs. At the proof size the constants are:

.. list-table::
   :header-rows: 1

   * - Phase
     - Cycles
     - Proof
   * - last R beat to row offered, ``HK_CAL_CYCLES``
     - 16, exactly
     - ``snap_timing``
   * - row offered to covariance start, ``HK_FETCH_LEAD``
     - below 192
     - ``snap_timing``, ``chol_timing``, ``cov_timing``
   * - covariance start to hand-over, ``HK_COV_CYCLES + HK_FB_CYCLES``
     - 53 + 36, exactly
     - ``cov_timing``
   * - hand-over to last denominator, ``HK_CHOL_CYCLES + HK_SUB_CYCLES``
     - 113 + 134, exactly
     - ``chol_timing``
   * - last denominator to record, ``HK_SPEC_CYCLES``
     - 30, exactly
     - ``spec_timing``
   * - record to WLAST, ``HK_WRITE_CYCLES``
     - at most 8
     - ``writer_timing``
   * - total, ``HK_LATENCY_BOUND``
     - at most 582
     -

The second row composes three proofs. A row is fetched only when
``lane_left_i`` is at most ``HK_FETCH_LEAD`` and no other row is fetched or
offered. The countdown is exact, so the lanes are released
``lane_left_i - 1`` cycles after the pop, and the row is offered at least
one cycle after the pop. ``hk_cov`` starts in the cycle the lanes are
released or, if they are idle already, in the cycle the row is offered,
provided a credit is free. No other row can take the lanes in between,
because a start needs an offered row. The composition holds under the
specification's conditions: a free result credit (the ring not full), AWREADY
and WREADY high, and the write response of the previous record received
before the next record is ready. Every proof in the table is unbounded, so
no depth limits the bound.

``top_order`` proves the same bound at the ports of the whole block, with
the real neighbours in place of the assumptions at each unit boundary. The
composition above remains the explanation of where the cycles go, and its
conditions are the conditions of the whole-top property. The whole-top
proof takes the write response condition of the specification's Latency
bound section as 64 cycles from BREADY. Without it the writer holds the next record, and with it the credit
of the request behind.

Whole-top proof
~~~~~~~~~~~~~~~

The harness ``dv/formal/fv_top.sv`` instantiates ``hk_rsp`` at the proof size
together with the property module ``dv/formal/fv_top_check.sv``. The module
has inputs only: port signals of the block, its internal reset and the ring
space decision of the result writer. ``dv/formal/fv_top_bind.sv`` binds the
same module into ``hk_rsp`` in the ``top_proof`` test, where Verilator checks
the same ``HK_PROVE`` lines. Its ghost logic counts accepted pushes (a
``REQ_PUSH`` write that completes without PSLVERR), rows (the R beat with
RLAST of a row's last burst) and records (the W beat with WLAST), each on 16
bits like the tag, and measures the age of every row whose record has not
left.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``RecordInPushOrder``
     - the first beat of the n-th record since reset carries tag n (modulo
       2^16), the tag of the n-th accepted push
   * - ``RecordOfPushedRequest``
     - a record leaves only while an accepted push has no record yet
   * - ``RecordOfFetchedRow``
     - a record leaves only for a row that has arrived
   * - ``RowOfPushedRequest``
     - a row arrives only for an accepted push
   * - ``RowsInFlight``
     - at most three rows are between their last beat and their record
   * - ``RecordWithinBound``
     - the WLAST of a row's record comes at most ``HK_LATENCY_BOUND`` (582)
       cycles after the row's last R beat
   * - ``RecordForEveryPush``
     - while a push has no record, a record leaves within ``PROGRESS_BOUND``
       (778) cycles of the previous record, or of the push if the block was
       empty

The first four say that records are the accepted pushes, each once, in push
order. The last two say that each of them gets its record. ``PROGRESS_BOUND``
is 4 cycles from push to pop, 64 for the read address and 64 for each of the
two beats, and then ``HK_LATENCY_BOUND``.

The two time bounds hold under conditions, which are checked and not
assumed. Once a condition fails they are not checked again until the next
reset, because a late record keeps its credit and delays the requests behind
it. The order and count properties hold without them. Since reset:

* AWREADY is high whenever AWVALID is, and WREADY whenever WVALID is;
* the ring is not full while the writer is idle;
* a write response comes within 64 cycles of BREADY;
* ARREADY comes within 64 cycles of ARVALID, and while a burst is
  outstanding an R beat comes at least every 64 cycles.

The first three are the specification's, the memory limits are those of its
64-cycle memory.

The harness assumes only the protocols and the reset:

* reset in the first cycle, with the AXI subordinate reset with the block;
* APB4, setup before access, signals stable until PREADY and PENABLE low
  after a completed transfer. Addresses, data, strobes and timing are free,
  so the host may push, be refused, write the ring registers, access tables
  and change the corrector settings at any time;
* AXI4 reads, R beats only for an accepted burst, on ID 0, with RLAST on the
  last beat of each burst, and RVALID, RLAST and RRESP held until accepted;
* AXI4 writes, a response only for a burst whose address and last beat were
  accepted, on ID 0, held until accepted;
* ready signals, gaps, data and responses (errors too) are otherwise free, as
  are the ADC inputs and the stream sink.

The proof script cuts the arithmetic that feeds no control. Every phase has a
fixed length whatever the data, so no cut value reaches a state machine,
counter, valid, owner, destination or tag.

.. list-table::
   :header-rows: 1

   * - Cut
     - What becomes free
   * - ``hk_cfma_real``
     - lane result values and status bits (valid, owner and destination are
       the lane's own pipeline)
   * - ``hk_cov_fadd``, ``hk_cov_fmul``, ``hk_fp_round``
     - the binary32 sums, products and roundings of averaging, loading and
       peak powers
   * - ``res_o`` of ``hk_sfu_recip``
     - reciprocal and root values (the valid and requester tag stay real)
   * - ``x_o``, ``nonfinite_o`` of ``hk_snap_cal``
     - calibrated elements
   * - peak list and ``den_nan_o`` of ``hk_spec_peaks``
     - peaks (a free peak valid only drops reciprocal issues from their
       fixed slots, the scan counter stays real)
   * - ``hk_sfu_solver``
     - the corrector solver, whose rsqrt requests are then free in every
       cycle
   * - ``hk_iqc``
     - the corrector, which meets the request path only in the register
       block and the solver

The solver issues only in cycles that neither ``hk_chol`` nor ``hk_spec``
uses, so free solver requests cover a solver that asks in every cycle and
cannot move a request-path result.

The properties alone are not inductive. The harness adds 44 strengthening
assertions, proved with them. Counts of the hand-overs between units (pops,
covariance starts, Cholesky starts, last denominators, records ready) tie
the request that each unit holds to its tag. The phase counter of the unit
that holds a request gives its time since the covariance start, and the age
of the request is at most ``HK_FETCH_LEAD`` more. Before the start the fetch
gate keeps age plus lane countdown within ``HK_FETCH_LEAD``. Under the
conditions a record leaves three cycles after it is ready, and the writer
and the credits are free long before the next record. These assertions name
internal registers and must follow when those are renamed. A bounded check
would need a depth of about 750 cycles to cover two requests, so the
properties are proved by induction.

Proof properties in simulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every property module is bound with ``bind`` into each testbench that drives
its unit, at the unit's testbench and at the top level. The binds sit in one
file per unit (``dv/formal/fv_cov_bind.sv`` for ``hk_cov``), which the unit
testbenches and the top level share. The ``snap`` and ``spec`` testbenches
keep binds of their own, with one rule turned off as the table below says.
So ``make test`` checks each proved property, each strengthening assertion
of the property modules and each neighbour rule on the traffic of the tests, at
production size and at the proof size, through resets in mid-traffic. The
top-level tests are the 34 of ``dv/tb/tests.list`` whose names
begin with ``top`` or ``iqc_top``. A failing property or rule stops the test
with an assertion error.

.. list-table::
   :header-rows: 1

   * - Property module
     - Bound in
     - Simulation form
   * - ``fv_cfma_check``
     - ``cfma``, ``cfma_one``, ``chol``, ``chol_proof``, ``chol_sub8``,
       ``chol_subst``, ``cov_lanes``, top-level tests
     - as proved
   * - ``fv_iqc_check``
     - ``iqc``, ``iqc_two``, top-level tests
     - models every channel and checks ``coef_o`` for whichever channel the
       host selects, where the proof watches one free channel held on
       ``coef_sel_i``
   * - ``fv_cov_check``
     - ``cov``, ``cov_proof``, ``cov_sub8``, ``cov_lanes``, top-level tests
     - watches every element of every request, where the proof watches one
       free element
   * - ``fv_ctl_check``
     - ``ctl``, ``ctl_proof``, ``ctl_channels``, top-level tests
     - the watched push is drawn with ``$urandom`` at reset and drawn again
       among the next pushes each time it is popped, where the proof holds
       one free push
   * - ``fv_chol_check``
     - ``chol``, ``chol_proof``, ``chol_sub8``, top-level tests
     - as proved
   * - ``fv_chol_ram_check``
     - ``chol``, ``chol_proof``, ``chol_sub8``, top-level tests
     - as proved
   * - ``fv_snap_check``
     - ``snap``, ``snap_proof``, top-level tests
     - as proved. The unit testbench binds it with ``CHECK_DONE_AFTER_TAKE``
       off, because its consumer frees a row in the cycle it takes the next,
       which the unit accepts but ``hk_cov`` never does. The top-level tests
       assert that rule.
   * - ``fv_spec_check``
     - ``spec``, ``spec_proof``, top-level tests
     - as proved. The unit testbench binds it with ``CHECK_ENV`` off, because
       it presents chains in random order, with a changing context and closer
       than one lane occupancy, which the unit accepts but ``hk_chol`` never
       produces. The top-level tests assert those rules.
   * - ``fv_top_check``
     - ``top_proof`` (``dv/formal/fv_top_bind.sv``)
     - as proved, described under Whole-top proof
   * - ``fv_writer_check``
     - ``ctl``, ``ctl_proof``, ``ctl_channels``, top-level tests
     - the watched record is drawn as for ``fv_ctl_check``. The write-time
       bound is checked for every record that reaches an idle writer and
       whose path stays clear (AWREADY and WREADY high whenever the matching
       valid is, and room in the ring), which the proof has in every cycle.
       The strengthening that fixes the writer's state pattern holds after a
       cycle with both ready signals high.

Every harness property runs in Verilator in its proved form. Each is one
expression, and none uses ``or`` of sequences, ``within`` or ``[->N]``. The forms above differ from the proof only in how a watched value
is chosen, in the writer's ready condition, which the proof ties high, and in
the two neighbour rules left out of the unit testbenches. The harnesses'
reset in the first cycle only has no counterpart in simulation, because the
property modules reset their ghost state with the unit. The lane stand-in of
``cov_order`` is replaced by the real lanes in ``cov_lanes`` and the
top-level tests, where the bound ``fv_cfma_check`` checks their six-cycle
latency, and by the testbench's lane model in ``cov`` and ``cov_proof``, and the tied write channel of ``writer_timing`` by
the clear-path condition above. The ``cov_order``
properties are stated over the window and the returned results, not over
coded operands (see Accumulation order), so that they hold for real data.

Planted faults
~~~~~~~~~~~~~~

Each proof was run once against a copy of the RTL with one line changed,
with the property modules in place. The repository holds none of these
changes.

.. list-table::
   :header-rows: 1

   * - Proof
     - Change
     - Outcome
   * - ``cfma_latency``
     - a lane drops the issue when ``x.re`` is infinite or NaN
     - pdr fails; a bounded run gives a trace at step 8
   * - ``iqc_swap``
     - the swap no longer needs the chirp marker
     - induction fails; a bounded run gives a trace at step 3
   * - ``iqc_swap``
     - the event bits leave one cycle after the sets change
     - ``SolvedEvent`` fails at step 2
   * - ``cov_order``
     - snapshot 1 starts from +0 instead of snapshot 0
     - induction fails; a bounded run gives a trace at step 13
   * - ``ctl_queue``
     - the queue's write-through bypass is removed
     - induction fails; a bounded run gives a trace at step 7
   * - ``cov_timing``
     - the drain is one cycle short
     - fails at step 90
   * - ``chol_timing``
     - the lanes are released one cycle early
     - induction fails; abc pdr gives a trace at step 329
   * - ``snap_timing``
     - the fetch gate admits ``HK_FETCH_LEAD + 1``
     - fails at step 3
   * - ``spec_timing``
     - the record is presented one cycle early
     - fails at step 34
   * - ``writer_timing``
     - WVALID is not raised when a record starts
     - fails at step 5
   * - ``top_order``
     - a fetch starts without a queued request
     - fails at step 6
   * - ``top_order``
     - the fetch gate admits ``HK_FETCH_LEAD + 40``
     - induction fails
   * - ``top_order``
     - the writer reads its record FIFO at the write pointer
     - induction fails
   * - ``iqc_swap``
     - the sum store is read at the accumulating channel instead of the
       squaring channel
     - induction fails on ``ReadNotWritten``; a bounded run with the RAM
       rules alone gives a trace at step 20
   * - ``chol_timing``
     - the substitution starts at cycle 9 instead of ``SUBST_AT - 3``
     - induction fails; a bounded run gives a trace at step 119, a factor
       read of the word being written
   * - ``chol_timing`` and ``chol_production``
     - the Z file write address takes the current chain instead of the
       building chain
     - ``chol_timing`` passes, because at the proof size reads and writes
       of a Z file never meet. Induction of ``chol_production`` fails on
       ``ReadNotWritten`` in all eight lanes; no trace from reset was run.

In simulation, ``RecordWithinBound`` tightened to 400 cycles on a copy of
the property module fails in ``top_proof``, whose directed script reaches
494 cycles.

The bound property modules were checked the same way. Each change below
was applied to a copy of the RTL and the named test was run on the copy with
``+verilator+error+limit+40``. The repository holds none of these changes.

.. list-table::
   :header-rows: 1

   * - Property module
     - Change
     - Test
     - Bound assertions that failed
   * - ``fv_cfma_check``
     - a lane drops the issue when ``x.re`` is infinite or NaN
     - ``cfma``
     - ``ResultAtLatency`` on every lane
   * - ``fv_chol_check``
     - the lanes are released one cycle early
     - ``chol``
     - ``ReleaseTiming``, ``LanesFree``
   * - ``fv_cov_check``
     - snapshot 1 starts from +0 instead of snapshot 0
     - ``cov_proof``
     - ``IssueAddendIsPreviousResult`` on every element
   * - ``fv_ctl_check``
     - the queue's write-through bypass is removed
     - ``ctl``
     - ``HeadDescriptorKept``, ``HeadTagInOrder``, ``QueueHeadWord``
   * - ``fv_writer_check``
     - WVALID is not raised when a record starts
     - ``ctl``
     - ``RecordWrittenInTime``, ``WriterArrival``, ``WriterState``,
       ``WriterStateReady``
   * - ``fv_iqc_check``
     - the swap no longer needs the chirp marker
     - ``iqc``
     - ``CoefFollowsSwapRule``, ``PendingFlag``, ``ActiveRegister``
   * - ``fv_snap_check``
     - the fetch gate admits ``HK_FETCH_LEAD + 1``
     - ``snap``
     - ``PopGate``
   * - ``fv_spec_check``
     - the record is presented one cycle early
     - ``spec``
     - ``RecordTiming``

The queue change was also run in ``top_proof``, where the bound
``fv_ctl_check`` fails with ``HeadDescriptorKept``, ``HeadTagInOrder`` and
``QueueHeadWord``, so the binds of the top-level testbenches fire as well.

The two rules that the unit testbenches leave out were switched on in a copy
of the testbench as well. ``spec`` then breaks ``DenChainOrder``,
``DenContextStable`` and ``DenSpacing``, and ``snap`` breaks
``DoneAfterTake``, as the table of bound modules says.

Not proved
~~~~~~~~~~

* Reset is assumed in the first cycle only. A reset in mid-operation is left
  to the testbenches, which check the proved properties through it.
* The lane proof covers timing and tags, not the value of a result. Whether
  a result depends only on its own operation is not proved, because a
  bounded comparison of two lanes does not finish in ten minutes.
* ``ReadNotWritten`` of the factor store and the Z files of ``hk_chol`` is
  proved at the proof and production sizes (a Z file is read and written in
  one cycle at production size only), and not at the layout sizes of
  ``hk_chol_factor`` (8-element subarray) and ``hk_chol_subst`` (four lanes,
  64 angles). That of the corrector's sum store is proved at 16 channels and
  not at the two of the ``hk_iqc`` layout. No proof is built with the layout
  defines. At those sizes the wrapper's own ``HK_ASSERT`` checks the rule in
  ``chol_sub8``, ``chol_subst`` and ``iqc_two``.
* The six strengthening assertions of ``fv_chol_ram_check.sv`` are proved,
  and they also run in simulation in ``chol``, ``chol_proof``, ``chol_sub8``
  and the top-level tests.
* The whole-top proof runs at the proof size only, with the corrector and
  the arithmetic cut as listed under Whole-top proof. Its time bounds hold
  under the conditions listed there, and a reset in mid-operation is not
  covered.
