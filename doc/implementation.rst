Hakea-RSP implementation
========================

We implement the block with the stock OpenROAD flow on ASAP7, at one 400 MHz
clock (2,500 ps) and at the slow (WC) and fast (BC) corners. Every run reads
one configuration, ``syn/config.mk``, and one SDC, ``syn/constraint.sdc``,
with ``DESIGN_NAME`` naming the design. With ``HK_SYNTH_MACROS`` defined,
every RAM of more than 4,096 bits becomes a ``fakeram7_256x32`` or
``fakeregfile_128x64`` macro, as the Hakea-RSP microarchitecture describes
under RAM wrappers.

.. list-table::
   :header-rows: 1

   * - Target
     - Design
     - Result
   * - ``make synth``
     - ``hk_rsp`` at production size
     - netlist timed at the slow corner before placement
   * - ``make pnr``
     - every unit, some at a reduced size
     - routed layouts timed at both corners
   * - ``make gates``
     - the proof-size top and three units
     - Icarus runs of the netlists from unknown state

The measured figures of ``make synth`` and ``make pnr`` are in the README,
under Measured results and Layout per unit.

Constraints
-----------

The clock ``core_clock`` on ``clk_i`` has a period of 2,500 ps and 50 ps of
uncertainty. Every other port faces a register of a neighbour, so it has
separate maximum and minimum delays.

.. list-table::
   :header-rows: 1

   * - Ports
     - Maximum delay
     - Minimum delay
   * - inputs
     - 1,000 ps
     - 20 ps
   * - outputs
     - 1,000 ps
     - -20 ps

The maximum delays leave 60 % of the cycle to the block, and the minimum
delays model a short path on the hold side.

The reset input is the one exception. In ``hk_rsp`` it feeds only the
synchronizer wrapper, so the SDC declares a false path from ``rst_ni`` for
the top alone. Inside the top, the ``rst_ni`` of a unit is the synchronizer's
registered output. A unit layout therefore keeps the data port budget on
``rst_ni``, and the flow times recovery and removal at every asynchronously
reset flop of the unit against it.

Synthesis
---------

``make synth`` (``syn/run_synth.sh``) runs the flow's synthesis of the whole
design at production size, with the slang front end. ``SYNTH_ARGS`` is
``-noabc``, which only keeps the generic Yosys ``synth`` pass from running
abc. The flow's script then maps the flops to ASAP7 cells with
``dfflibmap`` and the logic with its own abc step (the flow's speed script,
the slow-corner Liberty files and the 2,500 ps clock period), without
mapping adders to full-adder cells first, since ``ADDER_MAP_FILE`` is left
empty. The synthesis is hierarchical and keeps each of the eight units a
module of its own, so that cells are counted per unit. ``syn/sta.tcl`` then
times the netlist at the slow corner, and the Yosys statistics of the run
(``synth_stat.txt``) give the cells of each unit.

We time setup on data pins only. Recovery and removal are left out, because
the reset tree is buffered only at placement. Synthesis does not buffer a
net that leaves a kept module, and a select that fans out to hundreds of
pins shows nanoseconds of delay. We therefore time the netlist as synthesis
leaves it, then buffer by fanout before placement as the layout flow does
(``repair_design -pre_placement``, without resizing), and time it again. The
timing log gives the worst slack, the total negative slack, the failing
endpoints and the worst paths of both.

``syn/run_synth.sh`` fails on a missing or unparsed cell count or timing
figure and on a negative setup slack after buffering. The clocks are ideal and
the wires are wire load models, so the slack leaves out placement, routing
and the clock tree. Hold is printed but not checked, because with ideal
clocks the hold slack of input endpoints does not show what the clock tree
will give.

Layout
------

Unit by unit
~~~~~~~~~~~~

The full design is far past the 40,000 cells above which a release lays out
unit by unit, so ``make pnr`` (``syn/run_pnr.sh``) lays out each unit as a
design of its own, from the same configuration and SDC with ``DESIGN_NAME``
set to the unit. A unit past about 50,000 cells is laid out at a reduced
size, set by defines of ``hk_pkg`` for that run only (``HK_LAYOUT_LANES``,
``HK_LAYOUT_CHANNELS``, ``HK_LAYOUT_SUB_LEN``, ``HK_LAYOUT_ANGLES``). The
Makefile gives the defines of each design in ``PNR_DEFINES_<design>``.

The cells below are from the flow's synthesis of each unit alone
(``syn/run_pnr.sh`` with ``PNR_TARGET=synth``, the first step of ``make
pnr``), at commit dd481ca for the production sizes of the first six units,
5ad9eac for those of ``hk_cov`` and ``hk_chol``, and 0e78b79 for their
layout designs.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells, production size
     - Layout size
   * - ``hk_ctl``
     - 24,501
     - production
   * - ``hk_sfu``
     - 40,520
     - production
   * - ``hk_spec``
     - 28,005
     - production
   * - ``hk_snap``
     - 51,119
     - production
   * - ``hk_iqc``
     - 72,725
     - 2 of 16 channels
   * - ``hk_cfma``
     - 233,908
     - 1 of 8 lanes
   * - ``hk_cov``
     - 79,682
     - 8-element subarray, 36,135 cells
   * - ``hk_chol``
     - 129,490
     - ``hk_chol_factor`` with an 8-element subarray (34,378 cells),
       ``hk_chol_subst`` with 4 of 8 chain slices and 64 angles (33,184
       cells at 2a6e968), and the whole unit at the proof size (26,752 cells)

Reduced sizes
~~~~~~~~~~~~~

The layout sizes follow from the structure of each unit:

* ``hk_iqc`` keeps 2 of its 16 channels, the fewest that the corrector
  builds with. A two-channel build is a working corrector.
* ``hk_cfma`` keeps one of its eight identical lanes.
* ``hk_cov`` is laid out with an 8-element subarray. Fewer lanes would leave
  its 136 covariance words in place, while the 8-element subarray keeps all
  eight lanes and banks and holds 36 words.
* ``hk_snap`` has no identical slices to take away, so it is laid out at
  production size, a little past 50,000 cells.

``hk_chol`` cannot shrink as one design. Its factor schedule needs eight
lanes at a 16-element subarray, and a chain slice keeps its z file in the
128-word macro only while its chains times the subarray length stay 256. We
therefore lay out three designs:

* the factor part, ``hk_chol_factor``, with an 8-element subarray;
* the substitution part, ``hk_chol_subst``, with 4 of its 8 chain slices
  and 64 angles, which leaves each slice and its z file macro as in
  production;
* the whole unit at the proof size, for its control, its factor store and
  the wiring between its parts.

Inside ``hk_chol`` the ports of the two parts meet a register within a
multiplexer, a decoder or an adder on each side, and their other ports reach
the ports of ``hk_chol`` through one multiplexer or gate at most. The SDC's
port budgets therefore hold for them as for a unit.

``make test`` simulates the RTL of every layout design at its defines, as
the Hakea-RSP verification lists under Tests, and ``make lint`` checks every
layout design at its defines.

Port clock reference
~~~~~~~~~~~~~~~~~~~~

The SDC times ports against the ideal clock. Once the clock tree of a unit
is built, its registers see the clock 250 to 450 ps after the clock port,
while the registers of its neighbours, which hang on the same tree in the
full design, would still be timed at the ideal edge. Every port path of a
unit would then meet a register clocked that much later.

``syn/pnr_port_clocks.tcl`` runs before the clock tree (the flow's
``PRE_CTS_TCL``) and counts both delays of each port from the clock pin of
the register or macro at the end of the port's shortest path. OpenSTA keeps
one reference pin per port and clock, so a port has one reference, and the
shortest path decides hold. A port that feeds both a RAM macro and a
register meets hold only against the clock of the register that its shortest
path reaches. The delays stay the budgets of the SDC. A port without a timing path keeps the SDC's ideal
delays, and that includes ``rst_ni`` of the top, whose false path leaves it
without paths. The script prints how many ports it referenced.

Reset timing
~~~~~~~~~~~~

In a unit layout ``rst_ni`` has the data port budget and, like every other
input, a port reference, so the flow times recovery and removal at every
asynchronously reset flop of the unit. These checks form the flow's
``asynchronous`` path group. The corner report stops when a check finds no
path, so a unit layout in which the reset reaches no flop fails.

Placement density
~~~~~~~~~~~~~~~~~

Every unit is placed at a density of 0.55 except ``hk_snap``, which is
placed at 0.45 with one site of padding on each side of a cell in detailed
placement (``PLACE_DENSITY`` and ``CELL_PAD_IN_SITES_DETAIL_PLACEMENT``).
It is the largest of the layout designs, and at 0.55 detailed routing
still held 3,685 violations after three iterations, most of them M2
end-of-line spacing. At 0.45 with the padding
it routes to none.

Hold repair and clock tree
~~~~~~~~~~~~~~~~~~~~~~~~~~

Hold is repaired twice. The first repair works on placement parasitics
before routing, with the margin of ``HOLD_SLACK_MARGIN``, and the second on
global-route parasitics, with a margin of 20 ps for every design
(``syn/pnr_grt_hold.tcl``, the flow's ``PRE_GLOBAL_ROUTE_TCL``). The SDC's
50 ps clock uncertainty applies to hold as well as to setup, so a path from a
flop straight into a flop needs about 50 ps of delay beyond the cell's hold
time, and an input port with its 20 ps minimum delay needs a little more.

.. list-table::
   :header-rows: 1

   * - Repair
     - Design
     - Margin
     - Reason
   * - before routing
     - every unit but ``hk_spec``
     - 10 ps
     - A margin of 20 ps at this step takes ``hk_ctl`` past the repair's
       limit of buffers.
   * - before routing
     - ``hk_spec``
     - 3 ps
     - The 4,096 flops of the denominator register files sit 0 to 5 ps above
       hold after the clock tree, so a 10 ps margin gives each a buffer and
       reaches the buffer limit.
   * - after global routing
     - every unit
     - 20 ps
     - Detailed routing takes up to 17 ps of hold from an endpoint repaired
       to 10 ps on global-route parasitics. With 10 ps here, the address and
       write data pins of the ``hk_spec`` steering macros and registers and
       Z file pins of ``hk_chol_subst`` ended 7 to 9 ps short of hold at BC.

The repair stops at a limit of buffers of about a fifth of the design's
cells. The accumulator ring of each chain slice of ``hk_chol`` is therefore
written in place under a rotating one-hot pointer and read at the pointer,
instead of shifting 64-bit words from flop to flop. A shifted ring needed a
hold buffer on each of its flops (2,048 at the layout size of
``hk_chol_subst``), while the written ring has one input net per bit. The
write enables and the read select cost cells: a chain slice grew from 6,234
to 7,944 cells, about 13,700 cells over the eight slices of production, and
each pointer bit drives 128 loads.

The clock tree is built with ``-no_insertion_delay`` (``CTS_ARGS``). With
the default, the clock pins of the RAM macros form a tree of their own that
is balanced on slow-corner arrival, and its long leaf wires made the four Z
file macros of ``hk_chol_subst`` see the clock 30 to 70 ps after the
registers that drive their pins at the fast corner. The fake macros have a
hold time of 50 ps on every input pin, and with the uncertainty that left
their 431 address, data, mask and enable pins up to 111 ps short of hold.
Without the insertion delay target the macro clock pins arrive within about
20 ps of those registers at both corners. The macros' Liberty files carry no
insertion delay of their own, so nothing is lost.

Checks
~~~~~~

``syn/pnr_corners.tcl`` loads the routed design with its extracted
parasitics and propagated clocks. For each corner it writes the worst slack
and the failing endpoints of setup and hold (the ``core_clock`` group) and
of recovery and removal (the ``asynchronous`` group), followed by the worst
path of each in full.

``syn/pnr_check.py`` reads the flow's reports of each design and fails on
any of these:

* a missing report or metric, or a line it cannot parse;
* an unrouted net;
* a router DRC count that differs between the DRC report and the route
  metrics, or any router DRC violation;
* a negative slack, or a failing endpoint, of setup, hold, recovery or
  removal at either corner;
* a layout made with other defines than the Makefile's, with local changes,
  or at a commit since which a file of the design has changed (its modules
  in ``rtl/``, followed from the design down, the package, the assertion
  macros, the configuration, the SDC, the corner script, the port clock
  script or the hold script).

``make pnr`` also fails when the flow stops for a design.

The check prints one row per design with its defines, cells, core area, the eight
slacks, routed nets, DRC count, wall time and the commit that
``syn/run_pnr.sh`` writes beside the reports. A layout made with local
changes in ``rtl/`` or in the configuration, SDC, corner script, port
clock script or hold script is printed as not finished and fails the check.
The check ends with ``LAYOUT MET for every design`` or ``LAYOUT FAILED``,
and ``make pnr`` then runs ``make gates``.

At 9881f2b the layouts that finished took 46 to 74 minutes of wall time
two to four at a time with simulations alongside, ``hk_cfma`` 84 minutes
beside another layout and proofs, ``hk_chol_factor``
151 minutes beside another layout and a run of the CI command, and
``hk_cov`` 183 minutes beside another layout, proofs and a run of the CI
command, its detailed routing taking about 33 minutes for each of its
first four iterations, on 2 to 6
cores each (``NUM_CORES``, 4 by default) of our 8-core, 23 GB build
machine. Detailed routing sets the peak memory, 6.7 GB for ``hk_iqc``,
8.5 GB for ``hk_ctl``, 9.1 GB for ``hk_cfma``, 9.2 GB for ``hk_chol``, 11.8 GB for
``hk_chol_factor``, 12.3 GB for ``hk_sfu``, 12.4 GB for ``hk_chol_subst``,
12.9 GB for ``hk_spec``, 13.6 GB for ``hk_cov`` and 18.0 GB for ``hk_snap``, so ``hk_snap`` must
run alone and two of the larger units together can exceed the machine's
memory.

Gate-level simulation
---------------------

``make gates`` (``scripts/run_gates.sh``) synthesizes designs one at a time
with the flow's synthesis step and configuration, so with
``HK_SYNTH_MACROS``, and runs a testbench of ``dv/gates/`` on each netlist
in Icarus Verilog 13. The standard cells run as the platform's RVT models in
``verilog/stdcell``, unchanged, with its ``empty.v`` for the physical-only
cells and without its ``dff.v``. The bench forces no net. The two memory
macros run as our models ``fakeram7_256x32`` and ``fakeregfile_128x64``, which return unknown data
wherever the Liberty view leaves a read undefined (a read of the word being
written, the one-port read data after a write).

Every flop, every macro word and the reset input start unknown. From the
first clock edge in reset on, each run checks that the control outputs are
known, and low in reset where the specification says so: ``pready_o``,
``pslverr_o``, the AXI4 valids and readies, ``m_axis_tvalid_o`` and
``irq_o``, with ``req_valid_o``, ``credit_ok_o`` and the table access valid
of ``hk_ctl`` in place of the read channel and the stream in the run of that
unit. A run passes when it prints ``TEST PASSED`` and each of its ``GATES``
summary lines, and no failure line. A missing tool, file, netlist or
summary line fails the run, and so does a run still going after
``GATES_TIMEOUT`` seconds (a day by default). The script ends with ``N
passed, N failed`` and fails when no run was named.

.. list-table::
   :header-rows: 1

   * - Run
     - Netlist
     - Stimulus and expected values
     - Macro traffic
   * - ``proof_requests``
     - ``hk_rsp`` at proof size
     - the model's directed host script of that size, every record bit for
       bit
     - none, every RAM is flops at proof size
   * - ``proof_stream``
     - ``hk_rsp`` at proof size
     - the corrector stream ``iqc_gates`` through its first coefficient swap
     - none
   * - ``two_stream``
     - ``hk_rsp`` at proof size with ``HK_LAYOUT_CHANNELS=2``
     - the two-channel corrector stream ``iqc_gates_two`` through its first
       coefficient swap
     - none
   * - ``production``
     - ``hk_rsp`` at production size, from ``make synth``
     - a reset and one register read
     - reset only
   * - ``spec_macros``
     - ``hk_spec`` at production size
     - the 27 cases of ``spec_prod.txt`` (``dv/tb/gen_spec_vectors.py``),
       every record field and its cycle, every reciprocal request
     - the eight ``fakeram7_256x32`` steering banks
   * - ``ctl_unit``
     - ``hk_ctl`` at production size
     - the model's production host script ``host_directed``, every register
       read, every record bit for bit and every popped descriptor
     - none, the request queue is 32 words of 80 bits in flops
   * - ``regfile_macros``
     - ``hk_chol_subst`` at ``HK_LAYOUT_LANES=4`` and ``HK_LAYOUT_ANGLES=64``
     - the 26 cases of ``chol_prod.txt`` (``dv/tb/gen_chol_vectors.py``) on
       angles 0 to 63, every lane operand, denominator, release and
       steering read and its cycle
     - the four ``fakeregfile_128x64`` z files
   * - ``rtl_stream``
     - none, the RTL at proof size in Verilator
     - the stream of ``proof_stream`` from all-zero, all-one and three
       random initial states
     - none

The runs go in parallel. ``GATES_RUNS`` picks some of them and
``GATES_NETLIST`` names another production netlist. ``GATES_RECORDS`` and
``GATES_STREAM_CYCLES`` cut the record run and the two stream runs short
while we debug, and a run so cut counts as failed. A synthesis is skipped
when no picked run needs its netlist.

Whole top
~~~~~~~~~

``proof_requests`` replays the directed host script of the proof size, with
a reset in it, and compares every record with the model's. ``production``
takes the netlist that ``make synth`` leaves through reset and reads a
register in the first cycle out of reset.

``iqc_gates`` is written by ``dv/gates/gen_gates_stream.py`` from the
corrector model. It reaches the first coefficient swap as early as the
corrector allows: one 2^14-frame window of all 16 channels from the start,
the solver guard of the model, the swap at the next chirp marker, 64 frames
of corrected output and a register check, 275,128 stream lines in all.
``iqc_gates_two`` is the same plan on two channels, where the swap falls
in frame 20,480 and the stream has 41,565 lines. On the way
it has the refused ``WLOG`` write, the sequence error, the ignored chirp
marker off channel 0, the long sink stall and the rejected channels of the
start of ``iqc_main``.

``rtl_stream`` runs the same testbench and stream on the RTL in Verilator
from five initial states. A beat that is unknown at gate level but equal to
the model from every initial state of the RTL points at the pessimism of
unknown values in a four-state gate simulation, not at a dependence on the
power-up state.

Units with macros
~~~~~~~~~~~~~~~~~

``spec_macros`` writes all 2,048 steering words with the bench's own data
and reads every address of every bank through the steering port and 512
words through the host port. It then writes and reads single words back to
back, and runs each case with steering reads beside the peak search. One
case is cut by a reset in the middle of its search, and the first cycle
after that reset carries a host read and the first denominators again. A
special-function stand-in answers each reciprocal request with the exact
reciprocal from the case file, at the unit's latency. The bench compares
steering data only in the cycle after a read, because the macro leaves it
undefined after a write.

``ctl_unit`` builds the shared bench with ``HK_GATES_CTL``. The bench plays
the neighbours of ``hk_ctl``: the calibration and steering tables answer two
edges after the access as ``hk_snap`` and ``hk_spec`` do, the corrector
inputs are held idle, and a stand-in pops requests after zero to three
cycles, takes a credit and presents a record. At most two requests are in
flight, so a ring that is full holds back four requests, as the full-queue
part of the script expects. The record body comes from the model's record
file through the stand-in, so its comparison shows that ``hk_ctl`` writes
it unchanged. The tag and cell come from the popped descriptor, so they are
checked against the model's records. The row address, lambda and cell of
each popped descriptor are compared with the pushes that the model accepts.
Every record burst must carry ID 0, two beats of 16 bytes, INCR and zero
lock, cache and protection. The corrector configuration outputs are not
checked, because no input of that part moves.

``regfile_macros`` synthesizes the substitution of ``hk_chol`` at its layout
size. Each of its four chain slices keeps the 16 chains of production, so
each z file is a ``fakeregfile_128x64`` as in ``hk_chol``.
``dv/gates/gen_gates_subst.py`` takes the cases of the chol unit test and
traces every lane step of angles 0 to 63 with the model's lane arithmetic.
The trace must end on the z values and denominators of the case file and on
the model's own substitution of each angle, or the generator stops.

The bench plays the neighbours of ``hk_chol_subst``. The factor store answers
in the cycle after a read and holds its data. The steering banks answer in
the cycle after a read and give unknown data in every other cycle. A lane
stand-in compares each issued operation with the model's step for its lane,
chain and step slot, and only an exact match gets the model's result back
six cycles later. A z value read from a wrong word therefore spoils that
operation and every later step of its chain. Cycles without a result of the
unit carry results of the covariance owner, and half of these take a
destination that the unit has just used. The pivot pairs are unknown between
cases.

Each magnitude step writes one z value per chain and each update step reads
one. The write of the last chain of a step falls on the edge of the first
read of the next step, so reads beside and right after writes to other words
come in every row. The bench counts this traffic at the pins of each macro
and fails when a z file has none of either kind. Cases run back to back,
each started in the first cycle that the unit allows or up to three cycles
later. One case is cut by a reset in the middle of its substitution and
starts again in the first cycle after that reset, over the z words it had
written. The factorization, the factor store and the lanes are not in this
netlist, so the run does not cover their gates.

Results
~~~~~~~

Each run was one ``make gates`` with ``GATES_RUNS`` naming it, beside one
or two unit layouts. The column Commit gives the commit of the netlist.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Cycles and checks
     - Wall time
     - Commit
   * - ``two_stream``
     - pass
     - 41,823 cycles, 41,050 beats and 45 register reads equal to the
       model, 41,123 checks, control outputs known on every edge
     - 305 s synthesis, 1,208 s simulation
     - a1c3c85
   * - ``proof_requests``
     - pass
     - 21,545 cycles, 59 of 59 records equal, 418 checks, control outputs
       known on every edge
     - 327 s synthesis, 808 s simulation
     - a1c3c85
   * - ``ctl_unit``
     - pass
     - 15,801 cycles, 87 popped requests and 87 records equal, 17,339
       checks, control outputs known on every edge
     - 25 s synthesis, 15 s simulation
     - e1db7b6
   * - ``production``
     - pass, on the ``make synth`` netlist
     - 41 cycles, a reset and one register read, 4 checks, control outputs
       known on every edge
     - 27 s compilation, 22 s simulation
     - a1c3c85
   * - ``spec_macros``
     - pass
     - 10,650 cycles, 27 of 27 records equal, 17,178 checks, control
       outputs known on every edge
     - 18 s synthesis, 18 s simulation
     - a1c3c85
   * - ``regfile_macros``
     - pass
     - 63,740 cycles, 253,452 lane operations equal, 518,779 checks,
       control outputs known on every edge
     - 26 s synthesis, 322 s simulation
     - a1c3c85
   * - ``rtl_stream``
     - pass
     - five initial states
     - minutes
     - d4eb729
   * - ``proof_stream``
     - not finished
     - stopped past cycle 10,333 of 275,133 with no error
     - 27 minutes for the first 10,000 cycles
     - 16f76ec

In the two-channel stream channel 0 swaps to its solved coefficients and
channel 1 is rejected, and the stream runs 64 frames past the swap. So the
corrected beats of a swapped channel are shown known and equal to the
model at gate level on two channels, not yet on 16.

The 16-channel stream runs at about 0.16 s a cycle beside two layouts. The
time goes to the flops: each of the 28,817 flops of the 16-channel netlist
evaluates two primitives of the platform's model on each clock edge, and
the two-channel netlist, with 19,745 flops, ran at about half that time a
cycle. The run has 275,133 cycles, the first swap plus 64 frames that the
2^14-frame window allows, so it needs about 12 hours beside two layouts,
and no run has gone to the end.

The unknown beats of earlier runs came from four-state pessimism in the
corrector's moment store, which the Hakea-RSP verification shows under
Gate-level unknowns. Commit 03fbe9b resets the read register that carried
it.
