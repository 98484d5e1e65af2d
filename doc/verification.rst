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
invalid and overflow flags, and with an independent Fraction evaluation on
20,000 cases with two products. ``RECIP`` is compared with SoftFloat's
division, and ``RSQRT`` is checked to lie within half an ulp of the exact
value by squaring the rounding interval bounds. ``H`` and ``F`` are compared
with SoftFloat for every binary16 code and 20,000 binary32 values.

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

Channel 0 carries the reference document's case (amplitude ratio 1.528, 30
degrees). Channels 1 to 15 sweep the phase error from -35 to +35 degrees in
5-degree steps at the same ratio. Each channel sees four bin-centred complex
tones of amplitude 2,600 with white noise at 20 dB total SNR, random DC
offsets up to 300 and 16-bit quantization. The coefficients are solved
bit-exactly on one window of 2^16 samples and applied to the next. The worst
tone-to-image ratio after correction is 54.3 dB over all channels (about 9
dB before), against the 45 dB target. At 2^14 samples it is 48.8 dB.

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
   * - ``rh_j = H(r_j)`` overflows to infinity while ``r_j`` is finite
       (``r_j`` of 65,520 or more, that is a pivot below about 2^-32)
     - ``rl_j = RNE16(r_j - F(rh_j)) = -infinity`` by IEEE 754, so every
       scaled element becomes NaN and the request sets ``lane_invalid``,
       ``lane_nan`` and ``den_nan``
   * - a pivot clamped to the floor ``2^-126``
     - follows from the row above: a zero row, a negative or zero
       ``lambda`` or a NaN load gives no peaks
   * - ``lane_overflow``
     - cannot be set by any operand, because two binary16 products cannot
       lift a finite binary32 addend past the overflow threshold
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
512-record ring. ``host_directed.txt`` covers reset values, unmapped and
read-only accesses, table index checks, refused pushes, table and ring
accesses while busy, the corner rows, a full ring, a write error, a full
queue and a push that straddles a reset. A script starts right after reset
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
       ``status`` as ``{nan, overflow, invalid}``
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

The run solves three windows of 2^14 frames with rejections of every kind,
restarts a window after a sequence error, changes ``WLOG`` mid-window,
discards a window by clearing the estimation enable, misses chirp markers
while a set is pending (overrun), stalls the sink, and ends with a reset in
mid-window. ``--iqc-acceptance`` adds ``iqc_accept_*`` files in the same
format for the 2^16-sample image-rejection case.
