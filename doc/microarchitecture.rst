Hakea-RSP microarchitecture
===========================

The top ``hk_rsp`` holds eight units, the reset synchronizer and wiring. This
note gives the contract at every internal boundary, so that each unit can be
built and tested on its own. Types and constants are those of ``hk_pkg``.

Queue to fetch
--------------

``hk_ctl`` drives ``req_valid_o`` while the queue is not empty and shows the
head on ``req_o``. ``hk_snap`` pulses ``req_pop_i`` for one cycle, only while
``req_valid_o`` is high, and the head advances in the next cycle.
``hk_snap`` pops in the first cycle in which its fetch gate is open, except
in the first cycle after reset.

Tables
------

``hk_ctl`` issues one table access per APB transfer on ``tab_o``, a
single-cycle ``valid`` with ``write``, ``sel``, the word index ``addr`` and
``wdata``. Index ranges are checked in ``hk_ctl``, which never issues an
access outside a table. Only ``valid`` is cleared by reset. The other
fields have no reset and load with each APB transfer of ``TAB_DATA``,
because the steering banks take them at their pins and keep their contents
through reset, so a reset can only drop the enable of a write. ``hk_snap`` answers ``TAB_CAL`` and
``hk_spec`` answers ``TAB_STEER``. A read returns its word on ``cal_rdata_o`` or
``tab_rdata_o`` exactly ``HK_TAB_RD_LAT`` (2) cycles after the access, and
the word is held until the next access. Accesses are refused in ``hk_ctl``
while any request is queued or in flight, so they never meet the request
path's own reads of the tables.

Steering word ``a*M + i`` (angle ``a``, element ``i``) lives in bank
``floor(a / C)`` at address ``(a mod C)*M + i``.

Row hand-over
-------------

``hk_snap`` raises ``row_valid_o`` when a calibrated row is complete in a
buffer and not yet taken, with its context on ``row_ctx_o``. ``hk_cov``
pulses ``row_take_i`` to start on that row. From the next cycle ``win_o``
shows row elements 0 to M-1. Each ``win_shift_i`` pulse moves the window by
one element from the next cycle on, so after ``s`` pulses it shows elements
``s`` to ``s+M-1``. ``hk_cov`` gives S-1 pulses, none after the last
snapshot, and pulses ``row_done_i`` in the cycle after its last issue
period, which frees the buffer. ``hk_snap`` has two
buffers, so one row can be fetched while the other is in use.

Beats are registered and written raw into the buffer, and the elements are
calibrated in order, one per cycle, as soon as their beat is there. The
multiplier sums both exact products on one 2^-48 grid in 81 bits before its
single rounding, and an element is back in the buffer eight cycles after it
issues. When the beats arrive back to back, the last element issues
``HK_ROW_LEN - HK_ROW_BEATS + 2`` cycles after the R beat with RLAST of the
last burst. A fixed drain covers that case for every row, so ``row_valid_o``
rises exactly ``HK_CAL_CYCLES = 3*HK_ROW_LEN/4 + 10`` cycles after that beat
(46 at production size, 16 at proof size), whatever the beat timing.

Result credits
--------------

``hk_ctl`` holds ``HK_RESULT_SLOTS`` credits. ``credit_ok_o`` is high while
at least one is free. ``hk_cov`` pulses ``credit_take_i`` in the cycle it
starts a covariance, and ``hk_ctl`` returns the credit when the record's
WLAST is accepted. ``hk_spec`` never presents a record without a credit
behind it, so ``hk_ctl`` accepts ``res_valid_i`` unconditionally.

Lanes
-----

``hk_cfma`` takes ``cov_op_i`` and ``chol_op_i``. At most one of the two has
a valid operation on any lane in any cycle, which ``hk_cfma`` asserts, and
the valid one issues. ``res_o`` shows every result six cycles after issue
with its owner and destination. Each unit takes the results with its own
owner tag.

A lane is an operand crossbar in front of two real units (``hk_cfma_real``).
Every operand class takes the same path, and the stages below hold at most
one wide carry chain each. Only the valid bits are reset.

.. list-table:: Real unit stages
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - crossbar, operand classes, two 11 x 11 significand products, each
       left as a sum and a carry row by a tree of 3:2 compressors
   * - 2
     - each product's two rows added, both products shifted to one 2^-48
       grid and summed exactly in 81 bits,
       addend shifted into the sum window in parallel
   * - 3
     - product sum plus addend in a 134-bit window (2^-75 to 2^58)
   * - 4
     - leading-zero count
   * - 5
     - normalization shift, round and sticky bits
   * - 6
     - round to nearest even, special results

The lowest window bit is a sticky bit for addend bits below 2^-74. It is set
only when the product sum is at least 2^-48, so the result is then at least
2^-49 and its rounding point lies well above the sticky bit. An addend of
2^58 or more (exponent field 185 and up) is placed as if its exponent were
184, and the product sum, which is below a quarter ulp of such an addend,
shrinks to a sticky bit. A product sum of exactly zero bypasses the window
and returns the addend, which is the only way to get a subnormal result.
Finite terms never overflow, because the products stay below 2^33, far under
half an ulp of the largest addend, so the lane status has no overflow bit and
the ``NoFiniteOverflow`` assertion checks the claim.

``hk_cov`` pulses ``lane_start_o`` (together with ``credit_take_o`` and
``row_take_o``) in the first cycle of a covariance. It pulses
``chol_start_o`` with ``chol_ctx_o`` exactly ``HK_COV_CYCLES +
HK_FB_CYCLES`` cycles later, when the normalized matrix is in the store.
``hk_chol`` pulses ``lanes_release_o`` exactly ``HK_CHOL_CYCLES +
HK_SUB_ISSUE`` cycles after ``chol_start_i``, in the cycle after the last
step period of its substitution, and ``hk_cov`` may issue again from that
cycle on. At production size that period ends with the last issue, and at
proof size with ``P_S - C`` idle cycles.
``lane_left_o`` is loaded with ``HK_LANE_WORK`` in the cycle after
``lane_start_i``, falls by one each cycle and is zero when idle. It reaches
zero in the cycle after ``lanes_release_o``. Its width ``HK_COUNT_W`` holds
the larger of ``HK_LANE_WORK`` and ``HK_FETCH_LEAD`` (12 bits at production
size, 9 at proof size).

RAM wrappers
------------

Every RAM sits behind one of three wrappers, each with one cycle of read
latency. With ``HK_SYNTH_MACROS`` defined, as in the flow, synthesis maps an
array of more than 4,096 bits to an ASAP7 macro and keeps smaller ones as
flops. The register-file wrapper is flops at every size.

.. list-table:: RAM wrappers
   :header-rows: 1

   * - Wrapper
     - Ports
     - Past 4,096 bits
     - Read of the word being written
     - Read data after a write
   * - ``hk_ram_1p``
     - one, no write mask
     - ``fakeram7_256x32``
     - cannot happen
     - undefined until the next read
   * - ``hk_ram_1r1w``
     - one read, one write with a bit mask
     - ``fakeregfile_128x64``
     - undefined in the written bits
     - the last word read
   * - ``hk_ram_regfile``
     - one read, one write
     - flops
     - the old word
     - the last word read

The Liberty files of the macros do not say what a read of the word being
written returns, nor what the one-port macro shows after a write. Users must
not take such data. The flops of the two macro wrappers return the old word
and the last word read, but their simulation view inverts the undefined bits
instead, so a user that takes them fails its test. We invert rather than
drive X because Verilator gives an X one fixed random value, which can match
the old word. Synthesis and the proofs read the plain flop body. The
gate-level models in ``dv/gates/`` return unknown in both cases.
``hk_ram_1r1w`` asserts ``ReadNotWritten`` (no read of the word being
written) unless its user sets ``READ_WHILE_WRITE``.

.. list-table:: RAM instances at production size
   :header-rows: 1

   * - Instance
     - Wrapper
     - Built as
     - Read of the word being written
   * - ``hk_spec`` steering banks
     - ``hk_ram_1p``
     - ``fakeram7_256x32``
     - Table writes leave the read data undefined. ``hk_chol`` takes a
       bank's word only in the cycle after its own read, and a host read
       takes it only in the cycle after the host access.
   * - ``hk_chol_chains`` z file
     - ``hk_ram_1r1w``
     - ``fakeregfile_128x64``
     - never, because the write comes from the chain of the previous cycle
       and the chain sits in the upper address bits (``ReadNotWritten``)
   * - ``hk_chol`` factor store
     - ``hk_ram_1r1w``
     - flops, 120 x 32
     - never (``ReadNotWritten``)
   * - ``hk_iqc_moments`` sum store
     - ``hk_ram_1r1w``
     - flops, 16 x 218
     - never (``ReadNotWritten``)
   * - ``hk_ctl_queue`` queue
     - ``hk_ram_1r1w``
     - flops, 32 x 80
     - A push into the slot being read as the next head is forwarded from
       its own register and the RAM word is dropped (``READ_WHILE_WRITE``).
   * - ``hk_cov`` banks
     - ``hk_ram_regfile``
     - flops, 17 x 64
     - The accumulation and the averaging passes read slot 0 in their idle
       cycles and drop the word. The Cholesky port returns the old word.
   * - ``hk_spec_peaks`` denominator files
     - ``hk_ram_regfile``
     - flops, 8 x 32
     - The read of pair 0 meets the write of the last denominator, which is
       forwarded, and the word read is dropped.

Covariance store access
-----------------------

Each bank of the store is an ``hk_ram_regfile`` of ``HK_ELEMS_PER_LANE``
complex binary32 words, with one registered read port and one write port.
The accumulation, the averaging passes and ``hk_chol`` own the ports in
turn. The accumulation reads a slot one cycle before its operand is formed,
which the issue period of at least ``HK_LANE_LOOP`` (9) cycles allows.

Between ``chol_start_o`` and ``lanes_release_i`` the store belongs to
``hk_chol``. Bank ``l`` takes ``chol_store_i[l]``. A read with ``rd_en``
returns ``chol_store_rdata_o[l]`` in the next cycle. A write with ``wr_en``
takes effect at the clock edge, and a read in the same cycle of the same
slot returns the old value.

Steering reads
--------------

``hk_chol`` reads one address of every bank at once with ``steer_rd_en_o``
and ``steer_rd_addr_o``. ``steer_rdata_i[l]`` holds bank ``l``'s word in
the next cycle. ``steer_rd_sel_o`` switches the bank address pins from the
table access to ``steer_rd_addr_o`` and is high in exactly the cycles of
``steer_rd_en_o``. The select and the address come from registers without
reset, so a reset that falls in a read drops only the enable and leaves the
address pins of the banks as they were.

Substitution lanes
------------------

Every lane slice of the substitution (``hk_chol_chains``) keeps its own copy
of the step registers, loaded from the sequencer's next state in
``hk_chol_subst``. Each z register file then takes its read address, write
address and write mask from registers of its own lane, and no register
drives the macros of all eight lanes. The slice module carries the
``keep_hierarchy`` attribute, because synthesis would otherwise flatten the
slices and merge the identical copies back into one register.

Denominators and records
------------------------

``hk_chol`` presents the final denominators over ``C`` consecutive cycles.
In each, ``den_valid_o`` is high, ``den_chain_o`` is the chain ``c`` and
``den_o[l]`` is ``d[l*C + c]``. ``den_last_o`` marks the last, exactly
``HK_CHOL_CYCLES + HK_SUB_CYCLES`` cycles after ``chol_start_i``, and
``den_ctx_o`` is valid in all of them, with the pivot and lane flags of the
request folded in. ``hk_spec`` accepts the chains in any order.
``hk_spec_peaks`` keeps the denominators in two ``hk_ram_regfile`` files per
lane bank, one for even and one for odd chains, so that one entry read gives
an angle pair. ``hk_spec`` scans two angles per cycle, issues its
reciprocals in four consecutive cycles from a fixed offset after
``den_last_i`` (70 cycles at production size, 10 at proof size, nothing for
an empty slot) and pulses ``res_valid_o`` with the record exactly
``HK_SPEC_CYCLES`` cycles after ``den_last_i``.

Special functions
-----------------

A request on ``chol_req_i`` or ``spec_req_i`` gives its result on ``res_o``
with ``chol_res_valid_o`` or ``spec_res_valid_o`` exactly ``HK_SFU_LAT``
cycles later. The two never issue in the same cycle, which ``hk_sfu``
asserts. The solver issues only in cycles when neither does.

Corrector solver
----------------

``hk_iqc`` pulses ``solve_start_o`` with ``solve_wlog_o`` when a window's
sums are in its solver buffer, and keeps the buffer stable until
``solve_done_i``. ``solve_sums_o`` shows the buffered sums of channel
``solve_chan_i`` in the same cycle. ``hk_sfu`` raises ``solve_busy_o`` from
the start to ``solve_done_o``, returns each channel's outcome with a
``solve_valid_o`` pulse on ``solve_o``, and pulses ``solve_done_o`` once
after all ``HK_CHANNELS`` channels. ``hk_iqc`` then makes the set pending.
The channels come in order from 0 to ``HK_CHANNELS - 1``, and a rejected channel carries zero coefficients
beside its reason and offsets. ``solve_busy_o`` rises in the cycle after
``solve_start_i`` and falls in the cycle after ``solve_done_o``.

Register block and corrector
----------------------------

``hk_ctl`` drives ``iqc_cfg_o`` from its registers. ``hk_iqc`` reports
single-cycle events on ``evt_o`` that ``hk_ctl`` turns into sticky status,
interrupts and counters, the last reject reason of each channel on
``reject_o``, and the active coefficients of channel ``coef_sel_i`` on
``coef_o``.
