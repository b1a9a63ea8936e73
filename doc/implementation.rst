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
       ``SJ_ROUND``)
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
     - the RAM wrapper check and the gate-level reset check

Constraints
-----------

Every run uses the same SDC. A path that crosses a unit boundary is given
half the cycle on each side, so two units that meet at a port cannot both
use more than their half. This makes the unit results add up at the top
level. It also means that a combinational path from an input port straight
to an output port has no time at all, and must not exist.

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
175 bits) becomes two rows of three ``fakeregfile_128x64``. The large build holds 70 macros and the small
build 42.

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

The table gives the last run, with slacks in picoseconds at the slow
corner. "From flop" is the worst path that starts at a flop or a macro, and
"worst" also counts paths from input ports. ``g_dir[0]`` is the encrypt
direction and ``g_dir[1]`` the decrypt direction.

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells, large
     - From flop, large (ps)
     - Worst, large (ps)
     - Cells, small
     - From flop, small (ps)
     - Worst, small (ps)
   * - ``g_dir[0].u_egress``
     - 4,825
     - 851
     - 585
     - 3,406
     - 961
     - 562
   * - ``g_dir[0].u_egress.u_buf``
     - 47,263
     - 823
     - 823
     - 3,313
     - 1057
     - 1057
   * - ``g_dir[0].u_egress.u_pack``
     - 7,463
     - 818
     - 818
     - 2,910
     - 1138
     - 1138
   * - ``g_dir[0].u_ingress``
     - 18,924
     - 687
     - 297
     - 11,108
     - 722
     - 289
   * - ``g_dir[0].u_seq``
     - 36,459
     - 730
     - 730
     - 20,799
     - 805
     - 805
   * - ``g_dir[0].u_seq.g_lane[0].g_enc.u_lane``
     - 129,153
     - 138
     - 138
     - 129,153
     - 144
     - 144
   * - ``g_dir[0].u_seq.g_lane[1].g_enc.u_lane``
     - 129,273
     - 121
     - 121
     - n/a
     - n/a
     - n/a
   * - ``g_dir[1].u_egress``
     - 4,825
     - 851
     - 585
     - 3,392
     - 961
     - 562
   * - ``g_dir[1].u_egress.u_buf``
     - 47,049
     - 784
     - 784
     - 3,313
     - 1057
     - 1057
   * - ``g_dir[1].u_egress.u_pack``
     - 7,463
     - 823
     - 823
     - 2,910
     - 1138
     - 1138
   * - ``g_dir[1].u_ingress``
     - 18,046
     - 629
     - 311
     - 10,678
     - 682
     - 208
   * - ``g_dir[1].u_seq``
     - 36,453
     - 737
     - 737
     - 20,969
     - 778
     - 778
   * - ``g_dir[1].u_seq.g_lane[0].g_dec.u_lane``
     - 132,139
     - 94
     - 94
     - 132,139
     - 166
     - 166
   * - ``g_dir[1].u_seq.g_lane[1].g_dec.u_lane``
     - 129,708
     - 119
     - 119
     - n/a
     - n/a
     - n/a
   * - ``u_ctx``
     - 24,192
     - 157
     - -179
     - 19,951
     - 143
     - -173
   * - ``u_ctx.u_intake``
     - 7,659
     - 260
     - -110
     - 4,489
     - 228
     - -87
   * - ``u_keymgr``
     - 40,290
     - 472
     - -280
     - 5,999
     - 623
     - -220
   * - ``u_keymgr.u_port_dec``
     - 10,381
     - 351
     - -216
     - 1,564
     - 492
     - -348
   * - ``u_keymgr.u_port_enc``
     - 10,381
     - 351
     - -216
     - 1,564
     - 492
     - -348
   * - ``u_keymgr.u_port_twk``
     - 10,381
     - 351
     - -216
     - 1,564
     - 492
     - -348
   * - ``u_keymgr.u_unwrap``
     - 17,297
     - 429
     - -323
     - 18,170
     - 545
     - -298
   * - ``u_regs``
     - 31,857
     - 577
     - 300
     - 12,362
     - 774
     - 350
   * - ``u_scope``
     - 76,670
     - 516
     - 156
     - 25,894
     - 558
     - 242
   * - ``u_tweak_gen``
     - 42,187
     - 493
     - 247
     - 41,921
     - 495
     - 244
   * - ``u_tweak_gen.g_tweak_lane.u_tweak_lane``
     - 127,957
     - 645
     - 645
     - n/a
     - n/a
     - n/a
   * - ``sj_top``
     - n/a
     - -284
     - -555
     - n/a
     - -303
     - -512
   * - total
     - 1,148,296
     - 
     - 
     - 477,569
     - 
     - 

The table above was measured before the change to the tweak line described
below. Both builds failed ``make synth`` with that RTL, for two reasons.

* ``sj_tweak_gen`` kept its lane-side result delay line in an unpacked
  array, which Yosys inferred as a memory of 2 words by 2064 bits (4128
  bits), and the flow refused it. The line is now a packed shift register
  with one enabled stage per lane stage, which stays in flops. A Yosys run
  of ``sj_tweak_gen`` on its own (small build parameters, up to
  ``synth -run :fine``) leaves no memory over 4096 bits. The whole of
  ``make synth`` has not been rerun on the new line yet.
* Setup fails on paths from the APB and descriptor ports, as listed below.
  Every flop-to-flop path meets timing, the tightest being the AES lanes
  (94 ps in the large build's decrypt lane, 30 logic levels, from the
  sequencer into round 1).

.. list-table::
   :header-rows: 1

   * - Path
     - Slack, large (ps)
     - Slack, small (ps)
     - Levels
     - Cause
   * - ``paddr`` to ``prdata`` (``sj_regs``)
     - -555
     - -492
     - 13 to 14
     - the read data is decoded from the address in the access cycle,
       with no time left at the port budgets
   * - flop to ``prdata``
     - -284
     - -303
     - n/a
     - the register read multiplexer takes more than half the cycle
   * - ``paddr``, ``penable`` to the key RAM write enables and the unwrap
       engine (``sj_keymgr``)
     - -216 to -323
     - -298 to -348
     - 17 to 27
     - APB writes reach the key manager through ``sj_regs`` without a
       register between them
   * - ``desc_valid`` to the intake and context flops (``sj_ctx``)
     - -110 to -179
     - -87 to -173
     - 23 to 24
     - the descriptor checks run in the cycle the descriptor arrives
   * - ``desc_valid`` to ``desc_ready`` (``sj_ctx``)
     - -484
     - -512
     - 14
     - a combinational path from an input port to an output port

The large build's egress buffer could not be reproduced at the size in the
table. ``sj_egress`` synthesized on its own with the same script and the
large build's parameters gives 10,811 cells and 6 macros for ``u_buf``. Of
these, 1,080 are the flops of the window (8 entries of 135 bits) and most
of the rest its write steering and read multiplexers. No array is left
outside the RAM wrapper. The whole-design figure will be taken again with
the next full run.

The large build is 1,148,296 cells and 169,631 um2 with 70 macros, of
which the five AES lanes are 648,230 cells. The small build is 477,569
cells and 74,414 um2 with 42 macros. Pre-placement figures have no wires
and no buffering, so layout can move them by about 100 ps either way. Round 1
of the encrypt lane, for example, is at -77 ps after synthesis and at +10 ps
after layout.

Layout
------

``make pnr PNR_WORK=<folder>`` runs the flow once per entry of
``PNR_UNITS``, in ``PNR_WORK/<unit>_<build>``, which must be outside the
repository. An entry is ``unit[:round][@build]``. The flow runs up to
``finish`` with ``NUM_CORES`` set from ``PNR_CORES`` (2 unless given), and ``syn/pnr_report.tcl`` then reads the
final database with its extracted parasitics and writes ``signoff.txt``.
Cell counts leave out fill, tap and decap cells.

A run may take at most 40,000 cells, so three units are laid out in part.

* An AES lane is about 130,000 cells. It is a chain of 14 identical round
  modules, so a round is laid out on its own (``sj_aes_enc_round`` and
  ``sj_aes_dec_round``, ``SJ_ROUND=1``, the round that also adds the
  initial key). Note that a round's input budget of half a cycle is
  pessimistic for rounds 2 to 14, which are fed by the previous round's
  flops.
* Egress in the large build is 59,217 cells, most of them in the flop
  banks and read multiplexers of its buffer. It is laid out at the small
  build's size (``sj_egress@small``, one lane, buffer in macros).
* The whole of ``sj_top`` is synthesized and timed only.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Cells
     - Area (um2)
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - DRC
     - Unrouted nets
   * - ``sj_aes_enc_round`` (round 1)
     - large
     - 14,553
     - 1,729
     - 9.7
     - 28.8
     - 487.0
     - 16.2
     - 0
     - 0
   * - ``sj_aes_dec_round`` (round 1)
     - large
     - 13,091
     - 1,611
     - 13.7
     - 15.8
     - 481.5
     - 10.6
     - 0
     - 0
   * - ``sj_egress``
     - small
     - 11,179 and 3 macros
     - 2,285
     - 371.6
     - 55.6
     - 628.0
     - 4.2
     - 0
     - 0
   * - ``sj_ingress``
     - large
     - 22,016 and 9 macros
     - 4,975
     - 18.0
     - 55.4
     - 300.1
     - 5.8
     - 0
     - 0

The slacks are the worst of all paths at that corner, including the
recovery and removal checks of the reset pins, and are measured on the
final database with parasitics extracted by OpenRCX. The AES rounds,
egress and ingress meet the sign-off rules: every net routed, no router DRC
violation, and no negative setup or hold slack at either corner. The rounds
and egress were laid out before the minimum input delay was raised from
30 ps to 100 ps, which only made their hold checks harder, and egress also
had ``rst_n`` driven by a ``BUFx2``.

``sj_regs`` (large, 31,610 cells after synthesis) fails setup. After clock
tree synthesis the worst slow-corner slack is -502 ps, with a total of
-19,081 ps, on ``paddr[3]`` to ``prdata[8]`` through 9 cells between the
port buffers, the same kind of path as in ``make synth``. Hold was met at
that point. The run was stopped there to give the machine to ingress, so
it has no routing or fast-corner figures. The read data path must be
registered in the RTL before this unit can pass, and until then ``make
pnr`` ends with a failure.

``sj_ctx`` (large) is in the default unit list as well. A first run, with
the descriptor checks still in the cycle of arrival, synthesized to 30,842
cells and 8,489 um2 of cell area. The core is 18,828 um2 at 45 %
utilization. After detailed placement the worst slow-corner slack is
-625 ps, with a total of -3,116 ps, on ``reg_ctx_sel[0]`` to
``ctx_reg_busy`` through 8 cells between the port buffers. That is a
combinational path from an input port to an output port, which has no time
under our budgets, so the status outputs to the register file must come
from flops before this unit can pass. The run took about 75 minutes from
synthesis to detailed placement with two cores on a loaded machine, 45 of
them in global placement.

Gate-level reset check
----------------------

For the egress run, ``make pnr`` also simulates the final netlist in Icarus
with the ASAP7 cell models (``*RVT*.v`` and ``empty.v``) and our macro
models. ``syn/tb/sj_egress_gate_tb.sv`` starts from unknown state, holds the
data inputs unknown, and requires every control output (``m_tvalid``,
``eg_ctx_hdr_ready``, ``eg_seq_credit`` and ``eg_ctx_free_valid``) to be
known from the second cycle of reset on. It then sends one 16-byte chunk
and checks the beat, the context free and the returned credit, so a
netlist that does not clock cannot pass.

The check passed on the final netlist of the egress run (``PASS
sj_egress_gate (123 checks)``). The same testbench fails at the second
cycle when the reset is never asserted, which shows that the cell models do
start from unknown state.

What was not run
----------------

* The whole of ``sj_top`` and the full AES lanes were not laid out, and
  egress was laid out only at the small build's size. Their timing is
  known only from ``make synth``, before placement.
* Only round 1 of each lane was laid out. The other rounds differ in the
  key schedule constants and in the AES-128 and AES-256 bypass logic.
* ``sj_xts_seq``, ``sj_scope``, ``sj_tweak_gen`` and ``sj_keymgr`` were
  not laid out, and ``sj_regs`` and ``sj_ctx`` were not routed.
* The synthesized netlist has not been run through a top-level test. The
  gate-level check covers egress only.
* Hold is checked only in layout, because ``make synth`` has ideal clocks.
