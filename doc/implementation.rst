Implementation
==============

The design is implemented on the ASAP7 PDK with the OpenROAD flow, at one
clock of 1739 ps (575 MHz). Two make targets do the work. ``make synth``
synthesizes the whole of ``sj_top`` for both builds with Yosys and times it
with OpenSTA at the slow corner. ``make pnr`` takes units one at a time
through the stock flow to detailed route and reports timing at the slow (WC)
and fast (BC) corners. Both need ``FLOW_HOME`` to point at the flow, and
both read their settings from ``syn/``.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``syn/config.mk``
     - flow configuration, one for every unit (``SJ_UNIT``, ``SJ_BUILD``,
       ``SJ_VARIANT``)
   * - ``syn/constraint.sdc``
     - the clock and the port budgets, shared by every run
   * - ``syn/synth.tcl``, ``syn/sta.tcl``
     - ``make synth``
   * - ``syn/pnr.sh``, ``syn/pnr_report.tcl``
     - ``make pnr`` and its sign-off figures
   * - ``syn/asap7/``
     - RAM wrappers that build large arrays from the platform's macros
   * - ``syn/models/``
     - simulation models of those macros
   * - ``syn/tb/``
     - the RAM wrapper check, the gate-level reset check and the netlist
       test of ``make gate``

Constraints
-----------

Every run uses the same SDC. A path that crosses a unit boundary is given
half the cycle on each side, so two units that meet at a port cannot both
use more than their half. This makes the unit results add up at the top
level. It also means that a combinational path from an input port straight
to an output port has no time at all, and must not exist. ``make elab``
fails on such a path at the ports of ``sj_top`` in both builds, counting
every input except ``clk`` and ``rst_n`` and cutting only at flops and
clocked memory reads.

.. list-table::
   :header-rows: 1

   * - Ports
     - Maximum delay
     - Minimum delay
     - Reason
   * - inputs other than ``rst_n``
     - 870 ps (half the cycle)
     - 100 ps
     - a neighbour's flop, possibly through its logic
   * - ``rst_n``
     - 435 ps (a quarter)
     - 100 ps
     - the reset synchronizer's flop and its buffer tree, no logic
   * - outputs
     - 870 ps (half the cycle)
     - 0 ps
     - a neighbour's flop, possibly through its logic

Port delays count from the clock at the ``clk`` port, before the unit's own
clock tree. The neighbour's flop hangs on the same tree, which is about
100 ps deep at the fast corner in our layouts, so the minimum input delay is
set to 100 ps. With 30 ps, the ingress layout needed a hold buffer on
nearly every input bit and stopped at the resizer's buffer limit. Outputs
assume the receiving flop's clock arrives no later than ours. Inputs are
driven by a ``BUFx2``, ``rst_n`` arrives with a 50 ps transition, and
outputs carry 2 fF.

Timing exceptions
-----------------

.. list-table::
   :header-rows: 1

   * - Exception
     - Where
     - Reason
   * - false path from ``rst_n``
     - ``make synth`` only (``syn/sta.tcl``)
     - The reset net has no buffer tree before placement, so its timing is
       meaningless there. Layout builds the tree and times the reset pins
       (recovery and removal) with the budget above.

Layout has no timing exception.

Memories
--------

The flow refuses a memory over 4096 bits, so such arrays are built from the
platform's macros. The flow reads ``syn/asap7/sj_ram_1r1w.sv`` and
``syn/asap7/sj_ram_1p.sv`` in place of the behavioural wrappers in
``rtl/common/``. They have the same module names, parameters, ports and read
timing. An array of up to 4096 bits stays in flops. A larger one is tiled as
shown below, with the top address bits selecting a row of macros and a
registered row select steering the read data.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Macro
     - Tile
   * - ``sj_ram_1r1w``
     - ``fakeregfile_128x64``, or ``fakeregfile_64x64`` when the depth is 64 or less
     - 64 bits wide, write mask tied high
   * - ``sj_ram_1p``
     - ``fakeram7_256x256``, or ``fakeram7_64x256`` when the depth is 64 or less
     - 256 bits wide

For example, the sequencer's tweak record in the large build (256 words by
175 bits) becomes two rows of three ``fakeregfile_128x64``. The large build
holds 97 macros and the small build 51.

The macro models in ``syn/models/`` are our own. A register-file read of the
word written in the same cycle returns the old word, as the behavioural
wrapper does, and an unknown enable or address spoils the array. The
one-port model changes its output only on a read. ``make synth`` first runs
``syn/tb/sj_ram_asap7_tb.sv`` in Icarus, which checks both wrappers against a
plain array for six shapes that tile in depth and width, with random reads
and writes and reads of the address being written.

Synthesis
---------

``make synth`` reads the RTL with ``read_slang``, keeps one module per unit
and per AES lane, runs ``synth -noabc``, maps flops and logic to the RVT
cells of the slow corner, and writes ``$(BUILD)/synth/<build>/``. It fails
if any memory over 4096 bits is left. ``cells.txt`` counts cells per kept
module (its own cells, without the modules kept below it), and
``timing.txt`` gives the worst setup path into each of them, both overall
and from a flop or macro.

Both builds of the present RTL meet 1739 ps with every path, port paths
included, and leave no memory over 4,096 bits. The two builds ran side by
side, each in a ``make synth`` of its own (``BUILDS=small`` and
``BUILDS=large``), with layouts and other jobs running beside them. Yosys
took at most 2.3 GB.

.. list-table::
   :header-rows: 1

   * - Build
     - Worst slack (ps)
     - Worst path
     - Worst from a flop (ps)
     - TNS (ps)
     - Cells
     - Area (um2)
     - Macros
     - Yosys run time
   * - small
     - +270
     - ``enc_in_tuser_bytes`` into the encrypt ingress, 12 levels
     - +483 (tweak generator flop into the encrypt lane, 25 levels)
     - 0
     - 529,659
     - 83,024
     - 51
     - 20 min
   * - large
     - +284
     - ``dec_in_tuser_bytes`` into the decrypt ingress, 13 levels
     - +334 (key manager flop to a key RAM's write address, 12 levels)
     - 0
     - 1,149,537
     - 176,031
     - 97
     - 46 min

The small run's netlist is the one of the netlist test below. The next
table gives each kept instance of the same runs with its own cells (without
the modules kept below it) and the worst setup slack of the paths that end
in it, in picoseconds. "From flop" counts only paths that start at a flop
or a macro, and "worst" also counts paths from input ports. ``g_dir[0]`` is
the encrypt direction and ``g_dir[1]`` the decrypt direction.

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells, large
     - From flop, large (ps)
     - Worst, large (ps)
     - Cells, small
     - From flop, small (ps)
     - Worst, small (ps)
   * - ``g_dir[1].g_lane[0].u_lane``
     - 139,305
     - +433
     - +433
     - 139,305
     - +538
     - +538
   * - ``g_dir[1].g_lane[1].u_lane``
     - 136,312
     - +418
     - +418
     - n/a
     - n/a
     - n/a
   * - ``g_dir[0].g_lane[0].u_lane``
     - 130,808
     - +442
     - +442
     - 130,808
     - +483
     - +483
   * - ``g_dir[0].g_lane[1].u_lane``
     - 126,099
     - +431
     - +431
     - n/a
     - n/a
     - n/a
   * - ``g_tweak_lane.u_tweak_lane``
     - 122,177
     - +677
     - +677
     - n/a
     - n/a
     - n/a
   * - ``u_scope``
     - 77,201
     - +511
     - +511
     - 26,962
     - +525
     - +525
   * - ``g_dir[1].u_seq``
     - 54,134 and 6 macros
     - +675
     - +675
     - 29,516 and 3 macros
     - +850
     - +850
   * - ``g_dir[0].u_seq``
     - 54,058 and 6 macros
     - +667
     - +667
     - 28,632 and 3 macros
     - +849
     - +849
   * - ``u_keymgr``
     - 42,514
     - +444
     - +444
     - 6,384
     - +714
     - +650
   * - ``u_tweak_gen``
     - 36,040 and 3 macros
     - +1090
     - +1090
     - 36,239 and 3 macros
     - +1043
     - +1043
   * - ``u_regs``
     - 31,883
     - +1054
     - +453
     - 11,938
     - +1127
     - +557
   * - ``u_ctx``
     - 30,935 and 16 macros
     - +515
     - +515
     - 27,029 and 8 macros
     - +514
     - +514
   * - ``g_dir[1].u_ingress``
     - 19,332 and 9 macros
     - +831
     - +284
     - 11,523 and 5 macros
     - +854
     - +303
   * - ``g_dir[0].u_ingress``
     - 18,867 and 9 macros
     - +799
     - +302
     - 11,480 and 5 macros
     - +831
     - +270
   * - ``u_keymgr.u_unwrap``
     - 17,202
     - +624
     - +624
     - 17,477
     - +593
     - +593
   * - ``u_jump``
     - 11,808
     - +1136
     - +1136
     - 11,808
     - +1136
     - +1136
   * - ``g_dir[1].u_egress.u_buf``
     - 11,484 and 6 macros
     - +814
     - +814
     - 3,313 and 3 macros
     - +1031
     - +1031
   * - ``g_dir[0].u_egress.u_buf``
     - 11,484 and 6 macros
     - +814
     - +814
     - 3,313 and 3 macros
     - +1031
     - +1031
   * - ``u_keymgr.u_port_twk``
     - 10,611 and 8 macros
     - +334
     - +334
     - 1,679 and 4 macros
     - +810
     - +810
   * - ``u_keymgr.u_port_enc``
     - 10,611 and 8 macros
     - +334
     - +334
     - 1,679 and 4 macros
     - +810
     - +810
   * - ``u_keymgr.u_port_dec``
     - 10,611 and 8 macros
     - +334
     - +334
     - 1,679 and 4 macros
     - +810
     - +810
   * - ``u_ctx.u_intake``
     - 8,729
     - +560
     - +497
     - 5,737
     - +611
     - +537
   * - ``g_dir[1].u_egress.u_pack``
     - 7,351
     - +820
     - +820
     - 3,141
     - +1147
     - +1147
   * - ``g_dir[0].u_egress.u_pack``
     - 7,351
     - +820
     - +820
     - 3,141
     - +1147
     - +1147
   * - ``g_dir[0].u_cts``
     - 6,035 and 6 macros
     - +931
     - +931
     - 4,419 and 3 macros
     - +1111
     - +1111
   * - ``g_dir[1].u_cts``
     - 6,237 and 6 macros
     - +943
     - +943
     - 4,125 and 3 macros
     - +1126
     - +1126
   * - ``g_dir[1].u_egress``
     - 4,836
     - +862
     - +585
     - 3,392
     - +960
     - +562
   * - ``g_dir[0].u_egress``
     - 4,825
     - +862
     - +585
     - 3,406
     - +960
     - +562
   * - ``g_dir[1].u_egress.u_merge``
     - 345
     - n/a
     - n/a
     - 324
     - n/a
     - n/a
   * - ``g_dir[0].u_egress.u_merge``
     - 345
     - n/a
     - n/a
     - 324
     - n/a
     - n/a
   * - ``sj_top``
     - 7
     - +579
     - +579
     - 886
     - +579
     - +579

The paths that failed in an early run of the whole design, and their fixes
in the RTL:

.. list-table::
   :header-rows: 1

   * - Path
     - Before (ps, large / small)
     - Fix
   * - ``paddr`` to ``prdata`` (``sj_regs``)
     - -555 / -492
     - the address and controls are registered in the setup phase, and
       ``prdata``, ``pready`` and ``pslverr`` leave from flops after one
       wait state
   * - flop to ``prdata``
     - -284 / -303
     - the read multiplexer now ends in a flop
   * - APB writes to the key RAM write enables and the unwrap engine
     - -216 to -323 / -298 to -348
     - commands and key bytes leave ``sj_regs`` from flops
   * - ``desc_valid`` to the intake flops, and to ``desc_ready``
     - -110 to -484 / -87 to -512
     - the descriptor is registered first and ``desc_ready`` is a flop
   * - ``sj_tweak_gen`` result line, refused as a 4,128-bit memory
     - n/a
     - a packed shift register with one enabled stage per lane stage, since
       replaced by a 64-entry table in register-file macros

The large build's egress buffer is 11,484 cells and 6 macros a direction
in the runs above, against 47,263 cells in that early run. Of these, 1,080 are the
flops of its 8-entry window and most of the rest its write steering and read
multiplexers. No array is left outside the RAM wrapper.

Pre-placement figures have no wires and no buffering, so layout can move
them by about 100 ps either way. Round 1 of the encrypt lane, for example,
was at -77 ps after synthesis and at +10 ps after layout.

Layout
------

``make pnr PNR_WORK=<folder>`` runs the flow once per entry of
``PNR_UNITS``, in ``PNR_WORK/<unit>_<build>`` (with ``_<variant>``
appended where the entry has one), which must be outside the repository.
An entry is ``unit[:variant][@build]``. The variant is the round of an AES
round unit or the direction (``enc`` or ``dec``) of a sequencer, and the
build is large unless given. The flow runs up to ``finish`` with
``NUM_CORES`` set from ``PNR_CORES`` (2 unless given). ``syn/pnr_report.tcl``
then reads the final database with its extracted parasitics and writes
``signoff.txt``, and the entry fails on negative setup or hold slack at
either corner (the recovery and removal checks of the reset pins
included), on an unrouted net, on a router DRC violation, or when the
router's DRC report is missing. The gate-level reset check below runs on
every final netlist. Cell counts leave out fill, tap and decap cells.

Before the flow, each entry is read from the RTL with its parameters and
``syn/port_paths.py`` looks for a path from an input port to an output port
that passes no flop. The half-cycle port budgets leave such a path no time
at all, so the entry fails there without a layout. ``make unit-paths``
runs this check alone for ``PNR_UNITS`` in under a minute, needs no
layout tools, and is part of ``make ci``. It passes for all 21 entries.
The paths it once found (namespace and slot readback multiplexers, readies
that followed the neighbour's valid, the stealing unit's bypass to the
egress, the tweak generator's forwarding of the alpha jump and the
sequencer's multiplexers in front of the AES lane) now each pass a flop
inside one of the two units they join, with no cycle added to a block's
latency (DR21).

Once the clock tree is built, a path from a flop to an output port also
carries the launch clock's insertion delay, 250 to 440 ps in these units,
while the output budget still ends at half the cycle of the ideal clock.
So a unit's flop-to-output logic has to fit in roughly 450 to 600 ps,
which ``make synth`` with its ideal clocks does not show. Layout found
four such paths and one combinational input-to-output path, and the RTL
now drives these ports from flops:

* ``irq`` of ``sj_regs`` leaves a flop one cycle after the OR over the
  pending context errors.
* ``ing_ctx_seg_ready`` of ``sj_ingress`` is the empty flag of a
  next-segment register instead of the repacker's take logic.
* ``sj_ctx`` offers a segment from flops and ``sj_top`` passes it in the
  cycle its header is taken, so ``eg_ctx_hdr_ready`` no longer reaches
  ``ctx_ing_seg_valid`` through the planner. The tweak request leaves a
  skid buffer (DR19).
* The planner takes headers through a one-entry skid (``sj_ready_skid``)
  whose empty flag is ``ctx_ing_hdr_ready``, and the segment queue keeps
  its head in entry 0 (``sj_head_fifo``), so both ports leave flops
  (DR20).

Two small pieces of logic sit in ``sj_top`` between units and belong to no
layout entry: the lane input multiplexer of each direction
(``sj_lane_feed``), which takes the key straight from the key manager and,
in the small build, lets a tweak encryption from the generator take the
write lane, and the return of that encryption to the generator. Their delay
comes out of the half-cycle budgets of the units on either side, which the
unit layouts do not see. ``make synth`` times them as part of the whole
design.

The default list holds every unit of the small build, rounds 1, 2 and 14 of
both AES lanes, and the large build's ingress, egress, context unit and
register file, whose sizes differ from the small build's. A run may take at
most 40,000 cells, so some units are laid out in parts.

* An AES lane is about 130,000 cells, a chain of 14 round modules, so it is
  laid out a round at a time. Round 1 also adds the initial key, round 2
  holds the other half of the AES-256 key schedule, and round 14 has no
  MixColumns and the final key. Rounds 3 to 13 repeat round 2's logic with
  other constants. A round's input budget of half a cycle is pessimistic
  for rounds 2 to 14, which are fed by the previous round's flops.
* The sequencers' lanes, the large build's tweak lane and the alpha-jump
  multiplier are instantiated in ``sj_top`` beside the sequencer and the
  tweak generator, so these units are laid out without them. The flow's
  synthesis gives about 29,000 cells for a small-build sequencer,
  35,134 for the tweak generator and 11,805 for ``sj_tweak_jump``.
* The large build's sequencers (about 40,300 cells each), scope resolver
  (about 77,000) and key manager (about 46,000) are not in the list. Their
  small-build versions are.
* The whole of ``sj_top`` is synthesized and timed only.

Every run uses 45% core utilization and a placement density of 0.60,
except the large build's register file (30%, 0.50) and context unit (35%,
0.55). Both are mostly wide multiplexers into flop arrays and records, and
at 45% their detailed routes had not converged. Detailed placement may
move a cell up to 100 um instead of the placer's default search of 500
sites, because the resizer's port buffers of ``sj_ctx`` can land under the
macro halos, beyond that reach.

Five units have timing repair settings of their own in ``syn/config.mk``,
which notes (b) to (h) below the table give with their reasons. The tweak
generator, the ingress unit and the small sequencer take wide inputs
straight into flops or into a RAM's write port. Once the unit's own clock
tree adds its insertion delay, each such bit needs a chain of hold buffers
against the 100 ps minimum input delay, and the resizer stops at a fifth
of the instance count, which the tweak generator exceeds. For these units
the flow's own repair after clock tree synthesis is skipped and
``syn/cts_repair.tcl`` runs the same repair with a cap of 40%.

The last hold repair ends at global routing, and detailed routing then
takes a few picoseconds of hold from the write data of the RAM and
register-file macros, whose models ask for a long hold time. A unit that
loses hold this way repairs it to a margin. The extra hold buffers sit on
the same paths and cost their setup slack. The small egress and stealing
units pass without a margin but with little hold to spare at BC, so they
should get one when their logic next changes. The figures after global
routing in the notes come from the flow's own estimate of the wires.

A detailed route needs from 3.9 GB (an AES round) to 17.1 GB (the large
context unit), so we run at most two at once beside the other work on the
machine, and each takes from 15 minutes (a round) to 2 hours of wall time
there.

``make equiv`` (``syn/equiv.sh``) proves modules that changed since an
earlier layout equivalent in Yosys to the RTL that was laid out. It pairs
the flops of the two versions, so every output and every flop input is
proved equal from any common state. ``CHECKS`` picks some of the three
checks:

* ``round`` proves the present ``sj_aes_enc_round`` and
  ``sj_aes_dec_round``, whose key schedule is now the shared
  ``sj_aes_key_step``, equivalent to the RTL of the earlier round layouts
  for rounds 1, 2, 10, 11 and 14. Equivalence does not carry the layout
  figures over, because the flow synthesizes without ABC and its netlist
  follows the RTL's structure, so rounds 1, 2 and 14 of both lanes were
  laid out again (note (a)).
* ``wbuf`` proves the record buffer ``sj_rec_wbuf`` with its default
  select, as the sequencer, the stealing unit and the repacker use it,
  equivalent to the earlier revision (``WBUF_BASE``) that these units were
  laid out with. It runs at six sets of width, context count and depth
  (widths 4 to 129, 4 to 256 contexts, 2 and 3 entries), among them the
  carry record of both ingress layouts and the steal record of the small
  stealing unit. Only the planner selects the late hit of note (h). The
  check takes about 2 minutes, and a copy with one flop input changed in
  the default select fails it at every size.
* ``seq`` proves the present ``sj_xts_seq``, flattened, equivalent to its
  last one-module revision (``SEQ_BASE``) at the four parameter sets of
  the layouts, which ``SEQ_SETS`` picks from. It has failed at all four
  sets since the sequencer gained the bubble input of the small build's
  tweak slot (DR26), as it must, so only ``round`` and ``wbuf`` apply to
  the present RTL.

The table gives the latest run of every entry, each on two to seven cores
of a machine shared with the other layouts, with synthesis and with CI.
Every entry ran on the present RTL or on sources and settings that have
not changed since, except the small ``sj_tweak_gen``, whose row is its
best run, with the 15 ps hold margin it had before the present 25 ps
(notes (d) and (i)). The slacks
are the worst of all paths at that corner, including the recovery and
removal checks of the reset pins, measured on the final database with
parasitics extracted by OpenRCX. Every netlist in the table passes the
gate-level reset check below, and both egress netlists pass their chunk
test.

.. list-table::
   :header-rows: 1

   * - Entry
     - Cells
     - Area (um2)
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - DRC
     - Unrouted nets
     - Sign-off
   * - ``sj_egress@small``
     - 10,880 and 3 macros
     - 2,272
     - 368.7
     - 35.5
     - 623.1
     - 1.8
     - 0
     - 0
     - pass
   * - ``sj_cts@small``
     - 4,760 and 3 macros
     - 1,413
     - 234.0
     - 14.1
     - 572.7
     - 7.8
     - 0
     - 0
     - pass
   * - ``sj_scope@small``
     - 28,837
     - 3,550
     - 285.3
     - 42.0
     - 599.8
     - 43.7
     - 0
     - 0
     - pass
   * - ``sj_regs@small``
     - 13,910
     - 1,605
     - 268.8
     - 17.9
     - 583.8
     - 39.7
     - 0
     - 0
     - pass
   * - ``sj_tweak_jump@small``
     - 11,513
     - 1,497
     - 493.7
     - 19.4
     - 680.3
     - 31.1
     - 0
     - 0
     - pass
   * - ``sj_aes_enc_round:1``
     - 12,808
     - 1,572
     - 25.4
     - 20.4
     - 495.1
     - 45.9
     - 0
     - 0
     - pass (a)
   * - ``sj_aes_enc_round:2``
     - 12,333
     - 1,525
     - 38.8
     - 11.1
     - 497.6
     - 47.4
     - 0
     - 0
     - pass (a)
   * - ``sj_aes_enc_round:14``
     - 11,714
     - 1,438
     - 84.4
     - 11.0
     - 517.9
     - 43.1
     - 0
     - 0
     - pass (a)
   * - ``sj_aes_dec_round:1``
     - 13,004
     - 1,623
     - 13.7
     - 10.1
     - 481.0
     - 43.9
     - 0
     - 0
     - pass (a)
   * - ``sj_aes_dec_round:2``
     - 13,299
     - 1,636
     - 21.1
     - 13.6
     - 488.9
     - 39.4
     - 0
     - 0
     - pass (a)
   * - ``sj_aes_dec_round:14``
     - 11,955
     - 1,459
     - 35.8
     - 9.9
     - 497.7
     - 42.9
     - 0
     - 0
     - pass (a)
   * - ``sj_ingress@small``
     - 14,634 and 5 macros
     - 2,959
     - 171.8
     - 39.7
     - 304.0
     - 17.5
     - 0
     - 0
     - pass (i)
   * - ``sj_ingress@large``
     - 23,077 and 9 macros
     - 5,109
     - 80.3
     - 53.9
     - 236.4
     - 17.6
     - 0
     - 0
     - pass (i)
   * - ``sj_xts_seq:dec@small``
     - 36,775 and 3 macros
     - 5,983
     - 121.2
     - 73.9
     - 540.4
     - 17.4
     - 0
     - 0
     - pass (i)
   * - ``sj_xts_seq:enc@small``
     - 36,040 and 3 macros
     - 5,910
     - 68.8
     - 51.0
     - 516.0
     - 0.8
     - 0
     - 0
     - pass (i)
   * - ``sj_tweak_gen@small``
     - 46,856 and 3 macros
     - 6,957
     - 70.1
     - 43.9
     - 412.0
     - -4.0
     - 0
     - 0
     - fail (i)
   * - ``sj_ctx@small``
     - 36,533 and 8 macros
     - 6,544
     - 58.4
     - 75.0
     - 537.8
     - 9.5
     - 0
     - 0
     - pass (f)
   * - ``sj_keymgr@small``
     - 37,637 and 12 macros
     - 6,890
     - 29.7
     - 83.7
     - 390.2
     - 8.9
     - 0
     - 0
     - pass (e)
   * - ``sj_egress@large``
     - 25,712 and 6 macros
     - 4,550
     - 192.4
     - 53.6
     - 556.8
     - 28.0
     - 0
     - 0
     - pass (g)
   * - ``sj_regs@large``
     - 34,341
     - 3,934
     - 177.1
     - 55.5
     - 524.5
     - 39.3
     - 0
     - 0
     - pass (g)
   * - ``sj_ctx@large``
     - 47,278 and 16 macros
     - 10,219
     - 74.1
     - 75.8
     - 493.9
     - 13.7
     - 0
     - 0
     - pass (h)

(a) Laid out with the default settings on the present RTL, in which the
S-boxes share their inverter (``sj_aes_field_inv``) and both lanes share
the key schedule step (``sj_aes_key_step``). Each round's detailed route
took about 15 minutes on two cores and peaked at 3.9 GB.

(b) Both builds of the ingress unit take the 40% hold buffer cap and
repair hold to a 15 ps margin, because without one routing took 6.8 ps
(small) and 4.6 ps (large) of hold at BC from the write data of the
repacker's carry RAM. A 25 ps margin ran the resizer out of buffers in the
small build's clock tree step. Their present runs are in note (i).

(c) Both directions of the small sequencer plan their key read and lane
request a cycle ahead and send them from flops. They take the 40% hold
buffer cap and repair hold to a 20 ps margin, because without one routing
took 15.6 ps of hold at BC from the write data of the tweak record's
register-file macro. The decrypt direction gets 30 ps, because routing
later took 22.3 ps from the same write data (``u_unit.u_tweak_rec``). The
fields of the first pipeline stage load whenever the stage is free or
moves on, and only its valid bit waits for the accept (DR23), because an
enable that waits for the accept carries the group input, behind nine hold
buffers, to about 170 bits of ``s1_q``. Their present runs are in note
(i).

(d) The tweak generator keeps its waiting results in a small RAM and each
queue keeps its head in a register. Its inputs that go straight into flops
need hold buffers, so it takes the 40% cap. It repairs hold to a 25 ps
margin, because without one its repair ended at 0.1 ps on the result RAM's
write data, and with 15 ps routing still took about 19 ps there. Its
repair also aims for a 30 ps setup margin, because the jump tweak output
(``twk_jump_tweak``) leaves the first-tweak queue's head register and had
only 1.7 ps of setup after global routing. Global routing uses a routing
layer adjustment of 20% instead of the platform's 25%
(``syn/fastroute.tcl``), because the request ports enter at the top left
corner of the die, and their hold buffer chains, the request skids and the
job lines crowd it. On the RTL of release 1.0 the unit passed sign-off
with 10,666 hold buffers from the clock tree step, and only they took it
above the 40,000 cells of a layout run. The present run is in note (i).

(e) The key manager repairs hold to a 15 ps margin, because without one
the write data of the tweak key port's RAM (``u_port_twk``), launched from
the unwrap shift flops, was already 2.4 ps short at BC after global
routing. Its clock tree has no dummy loads, because one was placed on a
macro clock pin in a channel between macros at the die edge, where no
legal site was in reach. Its repair aims for a 50 ps setup margin, because
its key outputs came out of the tree only 20 ps inside their budget. The
clock tree step inserted 6,362 hold buffers, and the detailed route took
98 minutes on three cores and peaked at 11.5 GB.

(f) The small context unit repairs hold to a 15 ps margin, because without
one its repair ended at 0.0 ps on the write data of a planner record RAM
(``u_plan_rec``), which routing would take. It has the planner's late hit
select and intake's registered entry and descriptor copy of note (h). On
the present RTL the clock tree step inserted 5,087 hold buffers and the
repair after global routing 35 more. The worst setup path at WC ends in
the override register of a planner's record buffer
(``u_plan_rec.override_data_q``), and the worst hold at BC is on a planner
record RAM's write address. The detailed route took 69 minutes on five
cores beside CI and peaked at 12.4 GB, and the whole run took 108 minutes.

(g) The large egress unit uses the default settings. The whole run took 79
minutes on three cores, 55 of them in the detailed route, which peaked at
8.5 GB. The large register file uses the sparser floorplan given above.
Its detailed route took 52 minutes and peaked at 11.7 GB.

(h) The large context unit uses the sparser floorplan given above. Its
clock tree step places with the 100 um reach of the other placement steps
(``syn/cts_place.tcl``), because a leaf buffer of the record RAMs' clock
pins landed between macros whose halos close the channel, and could not be
legalized. Its repair aims for a 20 ps setup margin, because intake's range
compare into ``u_intake.below_low_cmp_q`` came out of global routing with
4.6 ps. It repairs hold with no margin, because a 15 ps margin lengthened
the hold chain on ``rst_n`` until its recovery checks failed by 29.1 ps.
The present netlist passes hold without one, and its recovery checks on
``rst_n`` have +878.0 ps.

The planner's record buffer takes its hit select out of the read cycle
(``LateHitSelect`` of ``sj_rec_wbuf``, which no other user sets, DR22).
Otherwise the chunk header's context would reach the buffer's index compare
and its fanout-48 select in the cycle it arrives, behind the chain of hold
buffers the input needs. The read cycle registers only which slot holds the
youngest match, and the next cycle picks that entry from its new slot, so
``rd_data`` still comes one cycle after the read and the planner's cycle
counts are unchanged. Intake registers the namespace entry in a state of
its own before any compare (DR24), so the 16-stage carry chain of the range
compare no longer starts at the ``scope_ctx_entry`` input. It also copies
the descriptor port into ``u_intake.desc_q`` in every idle cycle, so the
copy's enable, which fans out to about 160 bits, comes from the state flop
alone instead of from ``desc_valid`` behind its hold buffers.

On the present RTL the unit synthesizes to 39,181 cells, and the clock
tree step inserted 7,040 hold buffers and the repair after global routing
62 more, which take it above 40,000. The worst setup path at WC ends in a
planner record RAM's read address, and the worst hold at BC is on the same
RAM's write data. The detailed route took about 85 minutes on three to
seven cores, beside CI for most of it, and peaked at 17.8 GB.

(i) The two latency mends changed the small write port, the small
sequencer and the small tweak generator (design review DR26), and the
planner of the context unit in both builds (DR25, DR27). On the present RTL
the small ``sj_ingress`` passed sign-off at its first run, on two cores. The
encrypt ``sj_xts_seq`` passed at its first run too, on three cores, with
only 0.8 ps of hold at BC, which the next change of its logic should give a
larger margin. The decrypt ``sj_xts_seq`` and the large ``sj_ingress``,
which only gained an unused bubble port, passed at their first runs: the
decrypt sequencer with 6,992 hold buffers and a detailed route of 44
minutes on three cores that peaked at 11.2 GB, and the large ingress unit
with 4,063 hold buffers and a detailed route of 59 minutes on two cores that
peaked at 7.3 GB. All four netlists pass the gate-level reset check, which
now holds the bubble request known, because it comes from a reset flop of
the tweak generator.

The small ``sj_tweak_gen`` does not pass sign-off on the present RTL. Its
row gives its best run, with a 15 ps hold margin. There the clock tree step
inserted 10,675 hold buffers, all on inputs that go straight into flops
and none on the bubble delay line or the wait line. Of them, 3,988 sit on
the request ports, 3,011 on K_T, 1,781 on the jump tweak and tag and 1,389
on the lane block. The detailed route took 113 minutes on two
cores, peaked at 13.0 GB and ended with no violations, but hold at BC is
4.0 ps short on the result RAM's write data, where routing took about
19 ps of the margin. With the present 25 ps margin the clock tree step
inserted 11,633 hold buffers, and after global routing the unit had 47,871
cells, no overflow, +38.3 ps of setup at WC and every hold path repaired to
25 ps with 156 more hold buffers. Its detailed route did not converge.
After 44 iterations and three and a half hours on six cores it still had 7
violations, and it was stopped there.
The routed run's netlist passes the gate-level reset check.

Both builds of ``sj_ctx`` passed sign-off at their first runs on the
present RTL (notes (f) and (h)).

Gate-level reset check
----------------------

Every unit that ``make pnr`` lays out also goes through a reset check on its
final netlist (``6_final.v``), in Icarus with the ASAP7 cell models
(``*RVT*.v`` and ``empty.v``) and our macro models.
``syn/tb/sj_gate_reset.py`` reads the unit's port list from the netlist,
writes a testbench into the run folder and simulates it. The netlist starts
from unknown state, ``rst_n`` is unknown until it is asserted a quarter
cycle in, and it is released after four cycles. The check then runs 16 more
cycles.

The ports are sorted by the last word of their name. Control words are
``valid``, ``ready``, ``offer``, ``wait``, ``credit``, ``busy``, ``done``,
``pending``, ``start``, ``commit``, ``disable``, ``rd``, ``enable``,
``irq``, ``pready`` and ``pslverr`` (and ``tvalid``, ``tready``, ``psel``
and ``penable``).

.. list-table::
   :header-rows: 1

   * - Port
     - Driven or checked
   * - input ending in ``ready``
     - a random known value every cycle
   * - other control input, or an input ending in ``sel``
     - 0 (a select comes from a reset register)
   * - every other input
     - unknown throughout
   * - output ending in a control word
     - must be known at every sample from the second cycle of reset to the
       end
   * - every other output
     - not checked

The AES round units have no reset and no control output, because a
round only moves data and the valid bits travel beside it in
``sj_lane_ctl``. For them the check drives every input with random known
values and requires every output to be known after eight cycles, so it shows
that no part of the round holds an unknown value that known inputs cannot
flush. It says nothing about reset.

For egress, ``syn/tb/sj_egress_gate_tb.sv`` also runs. It sends one 16-byte
chunk and checks the beat, the context free and the returned credit, so a
netlist that does not clock cannot pass.

The script runs by hand on any netlist, with the unit's module name and a
run folder outside the repository, and it takes a unit out of a whole-chip
netlist too::

   python3 syn/tb/sj_gate_reset.py NETLIST sj_regs /tmp/gate_regs

Only the layout of encrypt round 14 had written its final netlist when
this check was first run, so it was also run by hand on the flow's synthesis
netlists (``1_2_yosys.v``) of the runs in progress and on every unit module
of the small build's netlist from ``make synth``. ``sj_cts`` is not a module of that netlist and was not
checked on its own.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Unit
     - Result
   * - final layout, large, round 14
     - ``sj_aes_enc_round``
     - pass, 385 output bits flushed
   * - final layout, large, rounds 2 and 14
     - ``sj_aes_enc_round``, ``sj_aes_dec_round``
     - pass, outputs flushed
   * - final layout, small
     - ``sj_regs``
     - pass, 7 control outputs
   * - final layout, small
     - ``sj_tweak_jump``
     - pass, 2 control outputs
   * - flow synthesis, small
     - ``sj_regs``
     - pass, 7 control outputs
   * - flow synthesis, large
     - ``sj_ctx``
     - fail, ``ctx_ing_seg_hdr_wait`` unknown at 2.5 ns, in reset
   * - flow synthesis, large, round 14
     - ``sj_aes_enc_round``
     - pass, 385 output bits flushed
   * - ``make synth``, small
     - ``sj_ingress`` (both), ``sj_egress`` (both), ``sj_regs``,
       ``sj_scope``, ``sj_keymgr``, ``sj_tweak_gen``, ``sj_aes_enc_lane``,
       ``sj_aes_dec_lane``
     - pass
   * - ``make synth``, small
     - ``sj_ctx``
     - fail, as above
   * - ``make synth``, small
     - ``sj_xts_seq`` (both)
     - fail, ``seq_ing_ready`` unknown at 10.5 ns, two cycles after reset
   * - flow synthesis, small, after the fix below
     - ``sj_ctx``
     - pass, 10 control outputs
   * - flow synthesis, small, decrypt, after the fix below
     - ``sj_xts_seq``
     - pass, 9 control outputs

The two failures were fixed in the RTL. ``sj_ctx`` decoded
``ctx_ing_seg_hdr_wait`` from the head entry of its segment queue, which has
no reset, whether or not a segment was offered, and ``sj_xts_seq`` read
``ing_seq_group.tq_pop`` into ``seq_ing_ready`` while ``ing_seq_valid`` was
low. ``sj_top`` qualified both with a valid or offer that was low, so the
top-level outputs stayed known (see below), but a unit that is taped out on
its own should not depend on that. The flag now includes the offer and the
tweak check includes the valid, which changes no handshake. The layouts of
``sj_ctx`` (large) and of the encrypt-direction sequencer were started on
the RTL before this fix.

Each check took 4 to 34 s and at most 1.6 GB (the sequencer). With
``--no-reset`` the reset is never asserted, and the check fails at the first
sample, ``FAIL gate_reset sj_regs: control outputs 00xxxxx, reset 1 at 2.5
ns``. The whole ``sj_top`` netlist fails the same way. This shows that the
netlists do start from unknown state.

Netlist test
------------

``make gate`` runs one top-level test on the small build's netlist from
``make synth`` (``GATE_NETLIST``, by default ``build/synth/small/netlist.v``).
``syn/tb/sj_top_gate_tb.sv`` is a plain testbench that runs both on the RTL
in Verilator, which must pass first, and on the netlist in Icarus with the
cell and macro models. The expected data comes from OpenSSL through
``syn/tb/sj_top_gate_vectors.cpp``, which writes its vectors into the build
folder, so nothing in the test is taken from the design.

The test goes through these steps:

#. Start from unknown state with unknown data inputs, assert the reset a
   quarter cycle in and hold it for four cycles. The control outputs
   (``enc_in_tready``, ``dec_in_tready``, ``enc_out_tvalid``,
   ``dec_out_tvalid``, ``desc_ready``, ``pready``, ``pslverr`` and ``irq``)
   must be known from the second cycle of reset to the end of the test, and
   all but ``pslverr`` must be low while the reset is asserted.
#. Wait for ``STATUS.km_ready`` and commit namespace 0 as a linear scope of
   32-byte units on slot 0.
#. Load a random XTS-AES-128 key into slot 0, wrapped by OpenSSL (RFC 3394)
   under a random ``rot_kek``, and check the load result and the slot state.
#. Encrypt one 32-byte I/O (unit ``0x1234``, two beats in one chunk) and
   compare the egress beats and sideband with OpenSSL's XTS.
#. Decrypt one 32-byte I/O of random ciphertext (unit ``0x5678``) the same
   way.
#. Check that no context or descriptor error was raised and that both
   contexts are free.

Every APB access must take exactly one wait state. The test fails on a
changed byte of the wrapped key (load result 2), of the expected ciphertext
or of the expected plaintext, which was tried on the RTL.

The testbench takes the build's parameters, and ``GATE_BUILD=large`` runs
the large build (two lanes, 256-bit beats, so each 32-byte chunk is one
beat). On the present RTL the test passed on the RTL and on the netlists of
both ``make synth`` runs above, in the same number of cycles on each:
``PASS sj_top_gate (1411 checks, 1155 cycles)`` on the small build
(529,659 cells and 51 macros) and ``PASS sj_top_gate (1681 checks, 1373
cycles)`` on the large build (1,149,537 cells and 97 macros). The small run
of ``make gate`` took 4.6 minutes and at most 5.4 GB, the large one 12.2
minutes and at most 11.9 GB, with layouts or CI running beside them. The table gives the figures of an earlier small run on an older
netlist, which show where the time and memory go.

.. list-table::
   :header-rows: 1

   * - Step
     - Time
     - Peak memory
     - Result
   * - Verilator build of the RTL testbench, no cache
     - 3 min 35 s
     - 0.8 GB
     - 
   * - RTL run
     - 0.2 s
     - 
     - ``PASS sj_top_gate (1394 checks, 1139 cycles)``
   * - Icarus compile of the netlist
     - 58 s
     - 5.1 GB
     - 
   * - netlist run
     - 4 min 39 s
     - 1.9 GB
     - ``PASS sj_top_gate (1394 checks, 1139 cycles)``
   * - netlist run without reset (``+no_reset``)
     - 39 s
     - 1.9 GB
     - ``FAIL sj_top_gate: control outputs xxxxx00x, reset 1 at cycle 1``

The cycle count starts at the first sample, 2.5 ns in, so cycle 1 of the
failing run is the second cycle of the clock.

The test covers XTS-AES-128 only, one context per direction, no
backpressure and no error path. XTS-AES-256, ciphertext stealing, zeroize
and the large build were not run on a netlist, and no timing (SDF) was
annotated, so the netlist run checks logic and reset, not timing.

What was not run
----------------

* The whole of ``sj_top`` and the full AES lanes were not laid out. Their
  timing is known only from ``make synth``, before placement.
* Rounds 3 to 13 of the lanes were not laid out. They differ from round 2
  only in the key schedule constants.
* ``make pnr``'s default list was not run whole in one go. Both builds of
  ``sj_ingress`` and ``sj_ctx``, both directions of the small
  ``sj_xts_seq`` and the small ``sj_tweak_gen`` ran on the present RTL,
  the last without passing sign-off. The small ``sj_cts`` and rounds 1, 2
  and 14 of both lanes ran on the RTL just before the sequencer's stage 1
  moved into ``sj_seq_unit``, and the small ``sj_egress``, ``sj_scope``,
  ``sj_regs``, ``sj_tweak_jump`` and ``sj_keymgr`` and the large
  ``sj_egress`` and ``sj_regs`` on earlier commits, on all of which their
  sources and flow settings are the same as now.
* The netlist test covers one XTS-AES-128 chunk each way. Stealing,
  XTS-AES-256, zeroize, backpressure and errors were not run on a netlist,
  and no run used SDF timing.
* Hold is checked only in layout, because ``make synth`` has ideal clocks.
