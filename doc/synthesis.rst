Plaster-WUS synthesis
=====================

When you run ``make synth``, it synthesizes the whole ``plw_top`` as one
design with the synthesis step of the stock OpenROAD flow on ASAP7 and times
the netlist with OpenSTA at the slow corner against the 368.64 MHz clock of
``syn/constraint.sdc``. It then synthesizes and times each unit separately,
which gives figures for each unit that finishes even when the whole design
does not. Arrays over 4,096 bits are ASAP7 RAM macros, and the decoder clock
gate is the library's integrated clock-gate cell.

These figures are estimates before placement, and you must not read them as
sign-off timing. ``make pnr`` takes the same ``syn/config.mk`` and
``syn/constraint.sdc`` on to routed layouts of the units, timed at both
corners (see Layout below).

Running it
----------

You need ``FLOW_HOME`` pointing at the OpenROAD flow, and ``yosys`` and
``sta`` on the path. Then run one of these:

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make synth``
     - the whole design, then every unit, then the summary
   * - ``make synth-top``
     - the whole design only
   * - ``make synth-top GL_LIST_MAX=2``
     - the whole design with two list paths (``LIST_MAX`` = 2), into
       ``build/synth/top_list2``, for the gate-level test
   * - ``make synth-units``
     - the units only, ``SYNTH_JOBS`` at a time (default 4), without the
       summary

The flow's synthesis of the whole design is stopped after
``SYNTH_TOP_TIMEOUT`` seconds (default 7,200), and its timing after 30
minutes. A unit is stopped after 30 minutes in Yosys or 15 minutes in STA.
``make synth`` runs all parts even when an earlier one fails and prints the
summary. It fails if the whole design or any unit does not finish, if a report
is missing or cannot be parsed, if a netlist check reports a problem, if a
register of the whole design has no clock, or if any setup slack is negative.

You will find all outputs in ``build/synth``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``summary.txt``
     - figures of the whole design and one line per unit
   * - ``top/flow.log``, ``top/logs``
     - output of the flow's synthesis steps
   * - ``top/results/asap7/plw/base/1_2_yosys.v``
     - mapped netlist of the whole design
   * - ``top/stat.txt``, ``top/check.txt``
     - cell count by type and area, Yosys netlist check
   * - ``top/timing.rpt``
     - worst setup path of the whole design, port budgets included
   * - ``top/internal.rpt``
     - worst setup path from a register or macro to a register or macro
   * - ``top/input.rpt``, ``top/output.rpt``
     - worst setup path from an input port and to an output port
   * - ``top/endpoints.rpt``, ``top/hold.rpt``
     - the 20 worst setup endpoints, the worst hold path
   * - ``top/check_setup.rpt``
     - register pins without a clock and unconstrained endpoints
   * - ``<unit>/...``
     - the same figures for each unit (``netlist.v``, ``stat.txt``,
       ``timing.rpt``, ``internal.rpt``, ``endpoints.rpt``, ``check.txt``,
       ``ram_macros.lib``)

Whole-design synthesis
----------------------

``syn/config.mk`` gives the flow the files of ``rtl/plw.f``, the slang
front end, ``SYNTH_ARGS = -noabc`` (the flow runs its own ABC mapping after
the generic synthesis), an empty adder map and the macro LEF and Liberty files
of each shape that the RAM wrapper can select (``syn/macros.mk``). The flow
reads the macros as black boxes from their Liberty, and their simulation
models therefore do not reach synthesis. It also defines ``PLW_ASAP7_ICG``,
which selects the library clock gate in ``plw_clock_gate``. The flow runs with
``SYNTH_HIERARCHICAL = 1``, which keeps the hierarchy through generic
synthesis and mapping. A flat run spent over an hour in the coarse checks and
optimizations of the whole block without finishing. ``SYNTH_MEMORY_MAX_BITS``
is raised to 8,192 bits, the largest constant table, because the flow also
counts ROMs as memories. All arrays over 4,096 bits that Yosys still infers
are ROMs (hashing powers, modulo spans, CRC remainders, polar reliability and
rank), which map to logic. All RAMs of that size are macros behind a wrapper.

You set the ``LIST_MAX`` parameter of ``plw_top`` with ``GL_LIST_MAX`` (2, 4
or 8, default 8), which is passed through the flow's ``VERILOG_TOP_PARAMS``.
The parameter sizes the decoder, the path-metric sorter and the CRC check, and
the commit check of the register block refuses larger list sizes. Below 8 the
run goes to ``build/synth/top_list<N>`` instead of ``build/synth/top``, which
keeps the full-size netlist. The gate-level test takes the same variable (see
the *Plaster-WUS verification* document, section Gate-level simulation).

OpenSTA then reads the five RVT slow-corner libraries of the platform, the
macro Liberty files and the flow's netlist ``1_2_yosys.v``. It stops if any
leaf instance has no timing model, applies ``syn/constraint.sdc`` and reports
the paths listed above. Before placement the clock is ideal. The clock gate
and the macros therefore add no insertion delay, and net delay is only pin
capacitance.
The paths launched by the reset synchronizer are set false in this step only.
Until placement builds its tree, the synchronized reset reaches about 10,000
flops and the decoder clock enable through one unbuffered inverter, whose slew
of about 99 ns makes all such paths meaningless. A unit layout times the reset
port of the unit at each flop. Only the units listed under Layout have been
laid out. The path from the synchronizer to the clock gate's enable exists
only in ``plw_top``, which is not laid out whole, and it is therefore not
timed after placement.

RAM macros
----------

Every RAM of the block sits behind the wrapper ``plw_ram_1r1w``, which has
one read and one write port and keeps its ports and timing whatever it maps
to. Read data is registered and valid in the cycle after the read enable, and
a read of the row written in the same cycle returns the old word. An array of
4,096 bits or fewer stays in flops. A larger one is tiled from one
``fakeregfile`` shape, in width and in depth, with the shape chosen by
``plw_ram_pkg`` from the array's ``DEPTH`` and ``WIDTH`` as the one of least
total macro area (LEF footprint times tile count). A depth tile is selected by
the upper address bits, and the read data of the tile that was read is
selected by a register of those bits. Unused columns of the last tile are
written with zeros, and the write mask is tied to all ones.

The current instances map as follows. Waste is the macro capacity that holds
no data.

.. list-table::
   :header-rows: 1

   * - Instance
     - Array
     - Bits
     - Macros
     - Capacity
     - Waste
   * - ``plw_skip_ctrl`` ``u_cand_ram``
     - 192 x 64, 1R1W
     - 12,288
     - 2 x ``fakeregfile_128x64`` (two in depth)
     - 16,384
     - 4,096 (25 %)
   * - ``plw_rate_recover`` ``u_acc_ram``, two instances
     - 32 x 176, 1R1W
     - 5,632 each
     - 4 x ``fakeregfile_32x46`` each (four in width)
     - 5,888 each
     - 256 each (4 %)
   * - ``plw_rate_recover`` ``u_ctx_ram``, four instances
     - 32 x 128, 1R1W
     - 4,096 each
     - flops
     -
     -
   * - ``plw_cand_gen_list`` ``u_attr_ram``
     - 96 x 18, 1R1W
     - 1,728
     - flops
     -
     -

That is ten macros in all. The candidate array takes two 128-row macros
because three ``fakeregfile_64x64`` would need more area, even though a
quarter of their rows is unused. Each of the four trial contexts has a
channel LLR store of its own, so that two cores can read two contexts in one
cycle. At 4,096 bits each, these stay in flops. Release 1.0 held its two
contexts in one 64 x 128 array on two ``fakeregfile_64x64`` macros.

The platform's Verilog stubs of ``fakeregfile_64x64`` and
``fakeregfile_128x64`` list the pins of a one-port RAM, which do not match
their LEF and Liberty. The models and the wrapper use the pins of the LEF and
Liberty (``rdata_out``, ``raddr_in``, ``ren_in``, ``wdata_in``, ``waddr_in``,
``wen_in``, ``wmask_in``, ``rclk``, ``wclk``), which are also those of the
``fakeregfile_32x46`` stub.

Macro simulation models
~~~~~~~~~~~~~~~~~~~~~~~

``rtl/plw_macros.f`` lists a simulation model for each shape, named as the
macro in its LEF, in ``rtl/macros``. The models are not synthesized. The
Verilator lint, each Verilator build that contains a RAM wrapper, the
``make elab`` read and the skip controller proof read them after
``rtl/plw.f``. The models behave as follows:

* A model writes the bits selected by the mask and reads on the same edge.
* A read of the row written at the same edge returns the old word, as the
  platform's behavioural model of the macro does.
* Read data is unknown after a cycle without a read, and Verilator turns it
  into a random value. A reader that expects the word to be held therefore
  sees wrong data.
* The model asserts that the enables and the addresses in use are known.

The Liberty files give no rule for a read and a write of the same
``fakeregfile`` row at one edge. The models follow the platform's model there
because the wrapper promises the old word and its users rely on it. If you use
a real register file macro, you must check it for this before tape-out.

Clock gate
----------

``plw_clock_gate`` instantiates ``ICGx1_ASAP7_75t_R`` when ``PLW_ASAP7_ICG``
is defined, which ``syn/config.mk`` does. Otherwise it is the latch and AND
model that simulation, lint and ``make elab`` read. The one latch that
``make elab`` allows is in this model.

The gated decoder clock is ``core_clock`` through the ICG, not a generated
clock, because the cell neither divides nor inverts the clock. OpenSTA carries
``core_clock`` through the cell to the decoder's registers and checks the
enable against the setup and hold of the cell. Clock tree synthesis sees the
ICG inside the tree of ``core_clock`` and balances the gated sinks with the
free-running ones. The SDC therefore has no exception for the gate.

Constraints
-----------

``syn/constraint.sdc`` has one clock of 2,712.67 ps (368.64 MHz) with 50 ps
uncertainty on ``clk_i``. ``make synth`` and ``make pnr`` stop before they
start a run if the period in the SDC is longer than that of 368.64 MHz, and
the layout summary refuses a unit that was laid out at another period than
the SDC gives. All other inputs and all outputs have a maximum delay of 40 % of
the cycle and a minimum delay of 20 ps. These port delays are taken from a
virtual clock, ``port_clock``, with the same period and uncertainty. Inside
``plw_top`` the flop that drives a unit input, or captures a unit output, sits
on the same balanced clock tree as the flops of the unit. In a layout the
virtual clock is therefore given the insertion delay of the unit's tree as its
source latency (see Layout below). Before clock tree synthesis both clocks are
ideal and the virtual clock has no latency.
In ``plw_top``, ``rst_ni`` is a false path because it is asynchronous at the
pin and released through the synchronizer. In a unit, ``rst_ni`` is driven by
the synchronizer's flop. It therefore keeps the input delays of the other
inputs, and recovery and removal are timed at each flop. The SDC has no
``current_design`` line and selects the case from the name of the design that
the tool has linked. Before placement the reset net is unbuffered. The
synthesis timing scripts therefore set the reset false, and recovery and
removal are checked only in the layouts.

Unit synthesis
--------------

Each unit top is read by ``syn/synth_unit.tcl`` with ``read_slang`` keeping
the hierarchy. Processes are lowered with the individual ``proc`` passes
except ``proc_prune``, which takes minutes on the constant tables of the polar
code and only removes redundant assignments. Each RAM wrapper instance is
replaced by a separate black box with the port widths of that instance, and
``syn/ram_liberty.py`` writes a Liberty model for it (read data 218 ps after
the clock, 50 ps setup and 13 ps hold on each input). The unit script
reads the macro models only to resolve the wrappers before it replaces them.

The rest is mapped as follows:

#. Copies of one submodule that elaborated to the same body (the decoder's
   eight path banks, for example) are replaced by one of them, which is found
   by comparing their RTLIL text.
#. The coarse steps of ``synth`` and ``synth -noabc -run fine:check`` build
   the generic netlist, with the hierarchy kept and arrays that stay outside
   the RAM wrappers mapped to flops. The generic gate count of each submodule
   is written to ``generic_stat.txt``.
#. ``dfflibmap`` maps to the slow-corner sequential library.
#. ``abc`` runs with the ``abc_speed.script`` of the flow at a delay target
   of 2,712.67 ps, with a ``BUFx2`` driver and a 3.898 fF load, which inserts
   buffers on high-fanout nets and sizes the cells. ABC maps one submodule at
   a time, because a flat decoder is too large for it to finish.
#. The mapped netlist is flattened (``flatten``), and tie cells,
   ``setundef -zero``, ``splitnets`` and ``check`` follow.

Because the hierarchy is kept through mapping, no constant or logic is
optimized across a submodule boundary, and ABC sizes each submodule against
its own ports rather than the whole path. STA times the flattened netlist, and
paths that cross submodules are therefore still timed whole.

The libraries are the same slow-corner files, with the platform's cells not to
use. ``syn/sta_unit.tcl`` times the netlist with the SDC, which gives a unit
port the block's 40 % budget. That budget is exact for ports that reach
``plw_top`` and pessimistic for ports between units. If you see a violation at
a port between units, you must check it against the unit on the other side
before you change the RTL.

What is not covered
-------------------

* No placement or routing, no wire load model and no parasitics (the layouts
  below add them for the units).
* Ideal clocks, with no insertion delay at the clock gate or the macros.
* Setup at the slow corner only. The hold report of the whole design is
  printed for reference and does not fail the target. There is no fast-corner
  run.
* In the unit runs, RAM timing is the fixed figures above, not the Liberty of
  the chosen macro shape, and paths that cross units are seen only as their
  two halves against the port budgets.

Results
-------

Whole design
~~~~~~~~~~~~

The figures below come from ``make synth-top``, the first step of ``make
synth``, which runs the flow's synthesis of ``plw_top`` with
``syn/config.mk`` and then the timing step of ``syn/sta_top.tcl`` on its
netlist. The design has two decoder cores (``DEC_CORES`` = 2) at eight list
paths. The run used revision ``c52b2ce``, whose RTL is the current RTL, on the
shared build machine beside two layouts and a CI run. Its flow synthesis took
41 minutes (2,469 s) at 3.7 GB peak (3.3 GB in Yosys), and the whole target
with timing 45 minutes (2,672 s). The unit rows under Units come from the
same ``make synth`` run.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - cells
     - 1,336,009
   * - flops
     - 166,382
   * - macros
     - 2 ``fakeregfile_128x64``, 8 ``fakeregfile_32x46``
   * - clock gates
     - 2 ``ICGx1_ASAP7_75t_R``, one per decoder core
   * - area
     - 172,862 µm², of which 1,210 µm² in macros
   * - worst setup slack
     - 413.7 ps, ``apb_req_i[53]`` to ``apb_rsp_o[33]``, input to output
   * - worst register-to-register slack
     - 568.6 ps, ``u_list_dec/state_q[3]`` of core 0 to an LLR bank row of
       path 7 (the f or g step)
   * - worst hold slack
     - −27.3 ps, ``apb_req_i[53]`` to ``u_regs/decoded_q``, with ideal
       clocks and the 20 ps minimum input delay

The two decoder cores hold about two thirds of the design. The worst setup
path is still the APB response of ``plw_regs``, which gets only 20 % of the
cycle as a path from an input to an output. The hold figure is at the slow
corner before clock tree synthesis, where hold is not yet repaired, and it is
not a check of this step. The maximum slew of the unbuffered reset net is
also reported as violated until placement.

Release 1.0, with one decoder core, gave 659,397 cells, 80,551 flops,
12 macros, 86,418 µm², 408.2 ps worst and 528.5 ps register to register
(revision ``ccc408f``, 27 minutes), timed at the 2,713 ps that the
constraints then gave.

Whole design at two list paths
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The netlist of the gate-level test comes from ``make synth-top
GL_LIST_MAX=2``. The figures below are of the two-core design (``DEC_CORES``
= 2) at two list paths, run on revision ``c52b2ce``, whose RTL is the current
RTL, on the shared build machine beside two layouts. The release 1.0 column
is the one-core netlist of revision ``ccc408f``, timed at the 2,713 ps that
the constraints then gave, and kept for comparison.

.. list-table::
   :header-rows: 1

   * - Figure
     - Two cores (``c52b2ce``)
     - Release 1.0, one core (``ccc408f``)
   * - cells
     - 655,622
     - 320,871
   * - flops
     - 96,678
     - 45,715
   * - macros
     - 2 ``fakeregfile_128x64``, 8 ``fakeregfile_32x46``
     - 2 ``fakeregfile_128x64``, 8 ``fakeregfile_32x46``, 2
       ``fakeregfile_64x64``
   * - clock gates
     - 2 ``ICGx1_ASAP7_75t_R``
     - 1 ``ICGx1_ASAP7_75t_R``
   * - area
     - 88,878 µm², macros included
     - 44,612 µm², macros included
   * - flow synthesis
     - 15 minutes (919 s), 2.0 GB peak (1.7 GB in Yosys)
     - 13 minutes (795 s), 1.0 GB peak in Yosys
   * - whole ``make synth-top`` with timing
     - 17 minutes (1,016 s)
     - not recorded
   * - worst setup slack
     - 413.7 ps, ``apb_req_i[53]`` to ``apb_rsp_o[33]``, input to output
     - 408.2 ps, the same path
   * - worst register-to-register slack
     - 809.7 ps, ``u_list_dec/state_q[1]`` of core 0 to an LLR bank row of
       path 1
     - 800.0 ps, ``u_list_dec/state_q[2]`` to an LLR bank row of path 1
   * - worst hold slack
     - −27.3 ps, ``apb_req_i[53]`` to ``u_regs/decoded_q``, as in the full
       design
     - −27.3 ps, the same path

Two paths instead of eight remove about half of the design, and the worst
path is again the APB response of ``plw_regs``. With two cores the two-path
netlist has about as many cells as the full-size netlist of release 1.0
(659,397). A second run of release 1.0, on revision ``7986405``, gave the same
cells, area and slacks with the flow's synthesis in 11 minutes (631 s), and
its netlist is the one that the release 1.0 gate-level rows ran on. An
earlier two-path netlist, of the RTL before the abort fixes of the skip
controller, had 319,255 cells and 836.5 ps of register-to-register slack.

Units
~~~~~

All rows come from the ``make synth`` run named above, which synthesizes
each unit separately with ``make build/synth/<unit>/done`` after the top, on
revision ``c52b2ce``. Its unit step ran in three parts beside the layouts
(``plw_rate_recover`` and ``plw_dec_core`` after the other ten), and the
summary of ``make synth`` was then written from all twelve. The clock is
2,712.67 ps and
slack is in picoseconds. "Worst path" includes the port budgets of the SDC,
and "internal path" runs from a register or RAM macro to a register or RAM
macro. ``plw_dec_core`` is one decoder core (list decoder, path-metric sorter
and CRC check) at eight list paths, and the sorter and CRC check also have
rows of their own.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - RAM boxes
     - Worst slack
     - Worst path
     - Internal slack
     - Internal path
   * - ``plw_regs``
     - 60,099
     - 11,560
     - 0
     - 443.5
     - ``apb_req_i[53]`` to ``apb_rsp_o[33]``
     - 1957.0
     - ``u_shadow.shadow_o[1578]_reg`` to ``u_check.entry_check_q[73]_reg``
   * - ``plw_cand_gen``
     - 65,721
     - 7,489
     - 1
     - 492.5
     - ``cfg_i[3354]`` to ``occ_o[0]``
     - 1550.9
     - ``u_enum.u_cce.scaled_q[4]_reg`` to ``u_enum.u_cce.step_q[7]_reg``
   * - ``plw_skip_ctrl``
     - 63,198
     - 9,308
     - 1
     - 321.1
     - ``item_ready_i`` to ``outcome_ready_o``
     - 1109.2
     - ``issue_bank_reg`` to ``issue_idx[0]_reg``
   * - ``plw_llr_fetch``
     - 26,325
     - 3,614
     - 0
     - 1128.8
     - ``beat_ready_i`` to ``u_pack._66_[3]_reg``
     - 1610.0
     - ``u_walk.starts_q[66]_reg`` to ``u_walk.ends_q[248]_reg``
   * - ``plw_descramble``
     - 2,193
     - 458
     - 0
     - 318.6
     - ``trial_ready_i`` to ``trial_ready_o``
     - 2256.0
     - ``trial_valid_o_reg`` to ``x1_q[13]_reg``
   * - ``plw_rate_recover``
     - 77,980
     - 11,395
     - 6
     - 1023.2
     - ``u_accum.row_q[1]_reg`` to ``beat_ready_o``
     - 1789.4
     - ``u_frozen.remaining_q[1]_reg`` to ``u_frozen.u_sequence.read_data_o[25]_reg``
   * - ``plw_dec_core``
     - 448,116
     - 48,548
     - 0
     - 373.7
     - ``u_list_dec.state_q[1]_reg`` to ``u_list_dec.g_path[7].u_bank.g_stage[4].lower_q[0][72]_reg``
     - 373.7
     - ``u_list_dec.state_q[1]_reg`` to ``u_list_dec.g_path[7].u_bank.g_stage[4].lower_q[0][72]_reg``
   * - ``plw_dec_dispatch``
     - 14,945
     - 2,581
     - 0
     - 388.2
     - ``core_ctx_release_i[0]`` to ``ctx_release_o[2]``
     - 2090.1
     - ``order_rd_q[0]_reg`` to ``outcome_o[162]_reg``
   * - ``plw_pm_sort``
     - 11,052
     - 590
     - 0
     - 921.1
     - ``metric_i[181]`` to ``before_q[79]_reg``
     - 1693.1
     - ``before_q[112]_reg`` to ``metric_o[41]_reg``
   * - ``plw_crc_check``
     - 20,274
     - 2,587
     - 0
     - 951.6
     - ``pi_rd_data_i[0]`` to ``entry_index_q[144]_reg``
     - 1039.5
     - ``read_ptr_q[0]_reg`` to ``syndrome_q[70]_reg``
   * - ``plw_dci_extract``
     - 11,862
     - 1,260
     - 0
     - 357.7
     - ``rec_ready_i`` to ``item_ready_o``
     - 1342.4
     - ``u_deint._2503_.B[1]_reg`` to ``dci_record[325]_reg``
   * - ``plw_report_wr``
     - 12,829
     - 2,268
     - 0
     - 335.4
     - ``ctx_held_i[1]`` to ``dec_clk_en_o[1]``
     - 1849.0
     - ``ring_wr_ptr_o[5]_reg`` to ``ring_wr_ptr_o[10]_reg``

All units in the table meet 2,712.67 ps before placement, through the port
budgets and register to register. The narrowest internal margin is a step of
the list decoder in ``plw_dec_core`` from its state to an LLR bank row
(373.7 ps), followed by ``plw_crc_check`` (1,039.5 ps) and the issue path of
``plw_skip_ctrl`` (1,109.2 ps). The narrowest overall figure is the
port-to-port path of ``plw_descramble`` from ``trial_ready_i`` to
``trial_ready_o`` (318.6 ps), which the port budgets leave 20 % of the cycle.
In release 1.0 (revision ``ccc408f``, at the 2,713 ps that the constraints
then gave) the decoder unit was ``plw_list_dec`` alone, with 414,369 cells,
161.7 ps worst (an input-to-output path) and 422.9 ps internal. The worst
path of the dispatch unit runs from ``core_ctx_release_i[0]`` to
``ctx_release_o[2]``, because each core's context is copied into a register
of the dispatch when it is bound. The APB
response of ``plw_regs`` still goes from ``apb_req_i`` to ``apb_rsp_o`` in the
same cycle for a zero-wait-state access, but the transfer is decoded in its
setup phase. Only ``PSEL`` and ``PENABLE`` therefore reach ``PREADY`` and
``PSLVERR``, where they are ANDed with a flop. In its row, ``apb_req_i[53]``
is ``PSEL`` and ``apb_rsp_o[33]`` is ``PREADY``. Before that change, the worst
slack was 39.9 ps, from ``PADDR`` through the access decode to ``PRDATA``.

``plw_report_wr`` had a negative port-to-port path from the ring read pointer
to the ring-full event and to ``rec_ready_o``, which returns to
``plw_dci_extract``. The ring-full flag is now registered, with the record
accepted in the same cycle counted. Neither output therefore depends on
``ring_cfg_i`` within the cycle.

``plw_rate_recover`` takes about three minutes, most of it in ABC. It used to
stay in the coarse ``opt`` and ``memory`` passes past the 30-minute limit. The
cause was the store of the input interleaver pattern in
``plw_rate_recover_pi``, which was written in a loop over all 164 entries of
both contexts with the context as a variable index. The store is now four
banks with one write each per cycle. The constant tables of
the polar code (reliability sequence, its rank, input interleaver and
sub-block de-interleaver) are ROM modules with a registered read of one row
per cycle.

``plw_list_dec`` used to be about 356,000 generic gates flat, and ABC did not
finish within the 30-minute limit. After the decoder's partial sums were
stored by row and its banks split into halves, it is 290,897 generic gates,
and with one ABC run per distinct submodule Yosys finishes in 16 minutes.
Its internal path is the f or g step, described in the decoder algorithm
document under Timing.

Layout
------

``make pnr`` runs the stock OpenROAD flow on ASAP7 from synthesis to the final
report, one unit at a time, with the same ``syn/config.mk`` and
``syn/constraint.sdc`` as ``make synth``. The unit is passed to the flow as
``DESIGN_NAME``, which is ``plw_top`` when nothing sets it, and ``make synth``
therefore still reads the whole design from the same file. The whole design is
1,336,009 cells, and a 60,000-cell route on ASAP7 takes about 18 GB of the 24 GB
of the build machine and about two hours. The block is therefore laid out unit
by unit, and the decoder core whole at one list path (see Decoder core laid
out whole).

Running it
~~~~~~~~~~

You need ``FLOW_HOME`` pointing at the OpenROAD flow. Then run one of these:

.. list-table::
   :header-rows: 1

   * - Command
     - What it does
   * - ``make pnr UNIT=plw_rate_recover``
     - lays out one unit, then prints its summary
   * - ``make pnr``
     - lays out every unit in turn, in the order of ``PNR_UNITS`` in
       ``syn/pnr.mk``, then prints the summary
   * - ``make pnr-summary``
     - writes the summary of the layouts that have finished, without running
       the flow

Because each unit has a separate work folder ``build/pnr/<unit>``, you can lay
out two units at once from two commands. Keep to two at a time, because memory
is the limit. The flow uses as many threads as the machine has cores unless
you set ``NUM_CORES`` on the command line (for example ``NUM_CORES=3``). A run
is stopped after ``PNR_TIMEOUT`` seconds (default 21,600). ``make pnr`` fails
if a unit does not finish, if a report or figure is missing or cannot be
parsed, or if any unit has a negative setup or hold slack at either corner, a
router DRC violation or an unrouted net.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``build/pnr/summary.txt``
     - one line of figures per unit, written by ``syn/pnr_summary.py``
   * - ``<unit>/flow.log``, ``<unit>/flow_seconds.txt``
     - output and run time of the flow
   * - ``<unit>/logs/asap7/plw/base``
     - the flow's logs and metrics of every step
   * - ``<unit>/reports/asap7/plw/base/6_finish.rpt``
     - the flow's final report, with the corners merged
   * - ``<unit>/reports/asap7/plw/base/5_route_drc.rpt``
     - the detailed router's DRC violations
   * - ``<unit>/reports/asap7/plw/base/7_*``
     - timing of the routed unit at each corner: figures
       (``7_corners.txt``), worst setup and hold paths, the 20 worst setup
       endpoints, clock skew, and slew, capacitance and fanout violations
   * - ``<unit>/results/asap7/plw/base/6_final.*``
     - final database, netlist, DEF, GDS, SDC and parasitics

Flow settings
~~~~~~~~~~~~~

The flow synthesizes each unit with the settings of the whole design,
hierarchy included. The core is sized for 40 % utilization and placed at a
density of 0.55. The RAM macros of ``plw_skip_ctrl`` and ``plw_rate_recover``
are placed by the flow's macro placer with a halo of 2 µm, and their LEF and
Liberty come from ``syn/macros.mk``. The ``fakeregfile`` shapes have no
GDS, and the flow is therefore told to accept them empty.
Synthesis maps to the slow-corner (WC) libraries. The later steps read the
Liberty files of both corners, macros included, which lets timing repair also
see the fast corner (BC).

The flow's final report merges the corners. ``syn/pnr_sta.tcl`` therefore
loads the final database with the extracted parasitics of ``6_final.spef``
and reports the worst setup and hold slack, total negative slack and clock
skew of each corner, and counts the signal nets that have no wire.

Once the clock tree is built, ``syn/pnr_latency.tcl`` reads the shortest and
longest insertion delay of ``core_clock`` from ``report_clock_latency`` and
gives them to ``port_clock`` as its early and late source latency. An input
is then launched at the earliest or latest edge that any flop of the unit
sees, and an output is captured at the earliest or latest such edge,
whichever is pessimistic for the check.

Only the rising edge is read, because every register and macro of a unit is
clocked on it. The falling edge reaches the sinks later (after clock tree
synthesis in ``make pnr UNIT=plw_skip_ctrl``, the latest fall arrives 46 ps
after the latest rise at the slow corner and 18 ps after it at the fast
corner), and a span that took it would capture outputs and launch inputs later
than any neighbouring flop does. A unit with a register on the falling edge
keeps both edges.

An SDC latency cannot differ by corner, and one range for both corners would
time a hold check between the fast corner's shortest and the slow corner's
longest insertion delay, which no die sees. ``syn/pnr_repair.tcl`` therefore
repairs in two steps once the tree exists. Setup is repaired with the slow
corner's span on ``port_clock``. For the hold step the minimum port delays are
moved from ``port_clock`` to ``core_clock`` at a clock pin of the unit's tree
(``-reference_pin``), while the maximum delays stay on ``port_clock``. Inputs
are launched at the pin with the fast corner's shortest insertion delay, and
outputs are captured at the pin with its longest. The delay of a pin follows
its corner, so each corner's hold checks see the tree of that corner, and the
setup checks that hold repair must not break keep the slow corner's span.

A reference pin launches and captures at its own early arrival and rising
edge, while the late value of the span is the latest arrival of either edge at
any sink. Before the hold step the script therefore times the worst input and
the worst output port both ways at each corner, on their paths to and from
flops, and lowers the minimum delays
of that direction by the largest amount by which the pin's view is the more
optimistic. Repair then
never sees more hold slack than the routed timing at either corner, and is up
to that amount more pessimistic at the other. The log of each repair names the
pins and the amounts.

After the step the port delays go back to ``port_clock``. The delays at the
reference pins stay in the SDC of every later step as a minimum of 10^6 ps,
which never binds, because OpenSTA crashes later on a removed delay that has a
reference pin. The repair after global routing therefore reuses the pins of
the repair after clock tree synthesis. The routed timing of
``syn/pnr_sta.tcl`` sets the span of one corner at a time and times that
corner with it. Before this latency was modelled, the 20 ps minimum input delay was
counted from the clock root while the flops behind it were clocked after the
whole insertion delay, and hold repair buffered almost every input (10,022
hold buffers in ``plw_report_wr``).

``syn/pnr_repair.tcl`` also lets timing repair add as many buffers as the unit
has instances, and repeats the repair from the larger design when that limit
is reached. This is needed because a unit whose inputs mostly go straight to
flops (``plw_descramble`` has more input bits than flops) can need more hold
buffers than the flow's default limit of 20 % of the instances allows. The
summary gives the number of hold buffers of each unit.

Hold is repaired to 20 ps of slack (``HOLD_SLACK_MARGIN``) rather than to
zero. The flow repairs on wires estimated from the global route, and the
parasitics extracted from the detailed route take a few picoseconds off the
shortest paths. The clock uncertainty of 50 ps applies to hold as well as to
setup. Even a flop that feeds itself through one gate therefore needs that
margin at the fast corner.

Hold repair may use the library's hold buffers ``HB1xp67`` to ``HB4xp67``.
The platform keeps every fractional-drive cell out of the flow to ease
congestion, and ``syn/pnr_repair.tcl`` allows these four only while hold is
repaired. Without them each hold delay is a chain of ``BUFx2`` cells of about
15 ps each at the fast corner, while one ``HB4xp67`` gives about 35 ps for
40 % more area. The repair picks the buffer with the most hold delay per area,
which is then ``HB4xp67``. The layouts at 368.64 MHz under Layout results
use these settings. Those at 2,713 ps were all made before this change, with
chains of ``BUFx2`` and a span of both clock edges.

A unit can ask for one more hold repair after global routing by setting
``PLW_GLOBAL_ROUTE_HOLD_REPAIR=1`` in its ``PNR_PARAMS_<unit>`` in
``syn/pnr.mk``. Only ``plw_skip_ctrl`` sets it. After the two steps above,
which the flow runs again on the global-route parasitics, ``syn/pnr_repair.tcl``
gives ``port_clock`` the fast corner's span, as the routed timing does for
that corner, and repairs hold once more with the flow's ``repair_timing
-hold`` and the same 20 ps margin. The flow's detailed placement and
incremental global route after its repair then place and route the new
buffers. The span is set for both analyses, because OpenSTA captures a hold
check at the late latency of the maximum analysis. While this repair runs,
the slow corner's checks therefore see the fast corner's span too. Its inputs
are then launched earlier than the slow corner's tree launches them, which is
pessimistic for hold and optimistic for setup on the input paths at the slow
corner, by the difference between the two spans (about 115 ps for
``plw_skip_ctrl``). A hold buffer that this repair adds on such a path can
take setup slack at the slow corner that the repair does not see, and only the
routed timing measures it.

Decoder core laid out whole
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The decoder core ``plw_dec_core`` (list decoder, path-metric sorter and CRC
check) is laid out as one unit with one list path, by ``make pnr
UNIT=plw_dec_core``, which sets ``LIST_MAX`` from ``PNR_CORE_LIST_MAX``
(default 1) through ``VERILOG_TOP_PARAMS``. At one path its synthesis gives
60,606 cells and 7,912 µm². At two paths the decoder alone synthesizes to
94,582 cells, and at the 0.25 to 0.35 MB per final cell that the detailed
router took in the unit layouts it would need 28 to 33 GB, more than the
24 GB of the build machine. One path is therefore the largest list size that
fits. ``LIST_MAX`` = 1 is a legal build, which passes ``make test-list_dec``
and the top-level cases of ``make test-top-list1-e2e_list1`` and
``make test-top-list1-list_max`` (the commit refuses every larger list size
with code 1).

The layout of revision ``c52b2ce`` meets every check at both corners at
368.64 MHz (the ``plw_dec_core`` row of the first table under Layout results).
All of the LLR bank, the f and g unit, the leaf, the partial sums, the walker
and the path module sit in it with their register-to-register paths, which
are timed routed at both corners. The worst of them at the slow corner runs
from the decoder's ``phase_q`` through the f and g unit into an LLR bank row of
stage 8, with 399.5 ps of slack. The worst setup path of the unit, 103.9 ps,
is the input-to-output pass from ``outcome_ready_i`` to ``ctx_release_o``
under the port budgets. The sorter's and the path module's merging across
paths is trivial at one path, and the decoder at two, four and eight paths,
including L = 8, is timed only by ``make synth``.

Release 1.0 laid out the decoder as its submodules, each as a unit of its own
from the same ``syn/config.mk`` and SDC: the schedule walker
``plw_list_dec_sched``, the LLR bank ``plw_list_dec_bank``, the f and g unit
``plw_list_dec_fg``, the leaf ``plw_list_dec_leaf`` and the partial sums
``plw_list_dec_psum``, each at the full size, and the path module
``plw_list_dec_paths`` at ``PNR_LIST_MAX`` paths. Their rows in the second
table are kept as history. ``plw_list_dec_fg`` has no flop, so as a unit
each of its paths runs from an input port to an output port and gets only the
20 % of the cycle that the input and output budgets leave. The misses of the
f and g unit, the LLR bank and the path module were all of that kind, and
the whole-core layout above times the same logic between flops. You can
still lay out these submodules with ``make pnr UNIT=<name>``, and the whole
decoder ``plw_list_dec`` with ``PNR_LIST_MAX``.

What the layouts do not cover
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The whole design is not laid out. The reset synchronizer ``u_sync`` and the
  decoder clock gate ``u_dec_clock_gate`` sit in ``plw_top`` outside all
  units. No layout therefore measures the path from the synchronizer to the
  clock gate's enable, which also carries the reset term that holds the gate
  open in reset, or the skew between the gated decoder sinks and the
  free-running sinks.
* The decoder core is laid out whole only at one list path. At two, four
  and eight paths it is timed only by ``make synth``, before placement.
* A path between two units is timed as two halves against the port budgets of
  the SDC, each launched or captured at the span of the clock tree of its unit
  rather than at the flop of the other unit.

Layout results
~~~~~~~~~~~~~~

The tables below are the output of ``syn/pnr_summary.py`` for the units
laid out by ``make pnr UNIT=<unit>``, with ports timed against the port clock
and its latency from the unit's clock tree, and with the corner timing of
``syn/pnr_sta.tcl``. Cells are the standard cells of the final layout, hold
buffers and tap cells included, and area and utilization are those of the
standard cells. Slack and total negative slack (setup and hold added) are in
picoseconds. Skew is the worst setup skew over both corners as OpenSTA
reports it, which includes the 50 ps clock uncertainty. Memory is the largest
peak of any flow step (always the detailed router). Run time is that of the
flow, with two to six threads, two layouts at a time, and tests and other
builds running on the same machine.

The first table holds the layouts at 368.64 MHz (2,712.67 ps), all on
revision ``c52b2ce``, whose RTL is the current RTL.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (µm²)
     - Util.
     - Hold buffers
     - WC setup
     - WC hold
     - WC TNS
     - BC setup
     - BC hold
     - BC TNS
     - DRC
     - Unrouted
     - Skew
     - Memory (GB)
     - Run time
   * - ``plw_report_wr``
     - 15,762
     - 2,094
     - 50 %
     - 2,915
     - 108.4
     - 79.2
     - 0.0
     - 317.7
     - 17.0
     - 0.0
     - 0
     - 0
     - 67.2
     - 5.4
     - 0:40
   * - ``plw_descramble``
     - 4,838
     - 570
     - 33 %
     - 680
     - 80.4
     - 82.6
     - 0.0
     - 303.4
     - 14.2
     - 0.0
     - 0
     - 0
     - 70.5
     - 2.0
     - 0:07
   * - ``plw_dci_extract``
     - 15,503
     - 1,801
     - 25 %
     - 2,296
     - 68.0
     - 80.0
     - 0.0
     - 293.8
     - 16.4
     - 0.0
     - 0
     - 0
     - 67.9
     - 5.4
     - 0:31
   * - ``plw_dec_core``
     - 69,588
     - 8,920
     - 45 %
     - 8,701
     - 103.9
     - 81.6
     - 0.0
     - 307.1
     - 15.5
     - 0.0
     - 0
     - 0
     - 98.8
     - 18.8
     - 1:36
   * - ``plw_dec_dispatch``
     - 29,718
     - 3,256
     - 13 %
     - 517
     - 91.4
     - 72.5
     - 0.0
     - 292.8
     - 15.1
     - 0.0
     - 0
     - 0
     - 80.7
     - 15.8
     - 0:27

Every unit in this table meets every check at both corners. All nets are
routed, the router reports no DRC violation, and no setup or hold slack is
negative, with recovery and removal of ``rst_ni`` included. The worst setup
path of each at the slow corner is a pass from an input port to an output port
under the port budgets (``dec_busy_i[1]`` to ``dec_clk_en_o[1]`` in
``plw_report_wr``, ``beat_ready_i`` to ``beat_ready_o`` in ``plw_descramble``,
``rec_ready_i`` to ``item_ready_o`` in ``plw_dci_extract`` and
``outcome_ready_i`` to ``ctx_release_o`` in ``plw_dec_core``). The worst hold
path at the fast corner runs between two flops in each of them.

``plw_dec_dispatch`` is laid out at 8 % utilization for its 5,304 port bits
(``PNR_PARAMS_plw_dec_dispatch``). It drives ``core_ctx_info_o`` from the copy
of each bound context, and the pass-through from ``ctx_info_i`` on which its
layouts at 2,713 ps missed setup is gone. Its worst setup path now runs from
``core_ctx_release_i[0]`` to ``ctx_release_o[0]`` (91.4 ps), and its worst
hold path at the fast corner from ``ctx_info_i`` into the copy (15.1 ps). The
flow's synthesis gives 14,945 cells. Hold repair made 493 insertions after
clock tree synthesis, where 4,374 endpoints were below the margin and the
repair stopped short of it (RSZ-0064), and 24 after global routing, which
closed the rest.

``plw_dec_core`` is laid out at one list path (see Decoder core laid out
whole). Its flow synthesis gives 60,606 cells, and hold repair made 8,695
insertions after clock tree synthesis and 6 after global routing. Its worst
register-to-register path at the slow corner runs from the decoder's
``phase_q`` through the f and g unit into an LLR bank row of stage 8, with
399.5 ps of slack (``report_checks`` between registers on the final database
at the slow corner's span). The flow was stopped for 22 minutes before its
detailed route, to let the CI run finish, so its run time of 1:36 in the
table holds about 1:14 of work. Its detailed router peaked at 18.8 GB with
four threads.

The layouts that follow were laid out and timed at 2,713 ps, the period that
the constraints gave before they were set to 368.64 MHz. Their routed
databases were not kept, so they could not be timed again at the new period.
Those of the units in the table above are replaced by it, and the others
stand as they were measured, with the known issues of the README listing
them.

The second table holds the layouts at 2,713 ps of the RTL with the second
decoder core, each on the revision named below it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (µm²)
     - Util.
     - Hold buffers
     - WC setup
     - WC hold
     - WC TNS
     - BC setup
     - BC hold
     - BC TNS
     - DRC
     - Unrouted
     - Skew
     - Memory (GB)
     - Run time
   * - ``plw_report_wr``
     - 18,454
     - 2,206
     - 52 %
     - 476
     - 138.2
     - 79.0
     - 0.0
     - 332.0
     - 17.3
     - 0.0
     - 0
     - 0
     - 66.9
     - 6.6
     - 0:29
   * - ``plw_dec_dispatch``
     - 42,019
     - 3,453
     - 17 %
     - 11
     - −19.4
     - 98.2
     - −115.9
     - 231.7
     - 17.1
     - 0.0
     - 0
     - 0
     - 93.0
     - 14.5
     - 1:02
   * - ``plw_dci_extract``
     - 19,019
     - 1,991
     - 27 %
     - 1,273
     - 80.1
     - 80.8
     - 0.0
     - 301.7
     - 14.9
     - 0.0
     - 0
     - 0
     - 69.6
     - 5.9
     - 0:42
   * - ``plw_dec_core``
     - 75,505
     - 9,115
     - 46 %
     - 12,846
     - 58.1
     - 83.1
     - 0.0
     - 281.9
     - 13.5
     - 0.0
     - 0
     - 0
     - 94.5
     - 18.9
     - 2:43

``plw_report_wr`` on revision ``3959417`` (``make pnr UNIT=plw_report_wr``)
meets every check. Its hold repair made 476 insertions after clock tree
synthesis, where 2,339 endpoints were below the margin, and none after global
routing. The worst hold path at the fast corner runs from ``rst_ni`` to the
flop of ``ring_wr_ptr_o[0]`` (17.3 ps). Against the release 1.0 layout it has
1,109 fewer cells. It ran beside the dispatch unit's layout.

``plw_dci_extract`` on revision ``05db502`` (``make pnr UNIT=plw_dci_extract``,
20 % utilization) meets every check in its first layout. Its RTL has since
lost only an assertion, which synthesis does not read. Hold repair made 1,270
insertions after clock tree synthesis and 3 after global routing. The worst
hold path at the fast corner runs from ``rst_ni`` to ``step_q[1]``
(14.9 ps). It ran beside the whole decoder core's layout, which was stopped
before its detailed route until this one had ended.

``plw_dec_dispatch`` (``make pnr UNIT=plw_dec_dispatch``) misses setup at
the slow corner by 19.4 ps (115.9 ps in total) in its second layout, and
meets every other check. Every failing endpoint is a bit of
``core_ctx_info_o``, on the path from ``ctx_info_i`` through the context
multiplexer selected by ``core_idx_q``. As a unit this path runs from an
input port to an output port and gets the 20 % of the cycle that the two
port budgets leave, less the span of the tree. It also needs hold delay,
because its inputs are launched at the early edge of the span and its outputs
captured at the late one. Hold repair put the buffers on it, and at the slow
corner the worst path carries seven of them in 1,738 ps. The count of 11 in
the table is the repair's own count of insertions (RSZ-0032), but the final
netlist has 19,341 hold buffer cells, which with the 5,303 port buffers make up
most of its 42,019 cells against 15,911 synthesized. In ``plw_top`` the same
multiplexer lies between the flops of the context pool and those of the
decoder cores, which ``make synth`` times against the whole cycle.

Its first layout, at 40 % utilization, stopped in pin placement (PPL-0024),
because its 5,304 port bits need a die perimeter of 509 µm against the
262 µm of that core. ``make pnr`` now lays it out at 8 %
(``PNR_PARAMS_plw_dec_dispatch``). The second layout went from synthesis to
clock tree synthesis on revision ``0ccf2a5`` and from global routing on
``3959417``, which differ only in the skip controller's repair. Its first
detailed route was stopped from outside after 22 minutes, with 7,795
violations left after the first iteration, to give the skip controller's
router the machine, and it was run again from the global route. The run time
in the table covers only that run, and the flow's steps add up to 5,085 s
(1:25). The router converged to no violation in eight iterations and peaked
at 14.5 GB, more than units of twice its cells, because of the pins and the
size of the die.

The RTL of ``plw_dec_dispatch`` has changed since these layouts. It now
copies the descriptor of each bound context into a register per core and
drives ``core_ctx_info_o`` from that copy, so the failing path above ends at
a flop inside the unit. The figures of both its layouts, here and in the
table, are of the earlier RTL, and the changed unit meets every check at
368.64 MHz (first table).

``plw_regs`` has no routed layout at the current RTL. With the cell table
of cross-carrier scheduling it synthesizes to 59,849 cells and places at
72,505 instances, against 42,411 cells for the whole release 1.0 layout.
``make pnr UNIT=plw_regs`` on revision ``dcf0049``, with the repair settings
before the hold buffers were allowed, made 13,774 hold insertions at clock tree
synthesis (13,164 endpoints below the margin, RSZ-0064) and 4,268 after global
routing, and the router read 103,423 instances. Its detailed router was stopped
by the kernel's out-of-memory killer three times. The first two runs, at
12.9 GB and 15.8 GB, shared the machine with a gate-level build and a second
layout and are not counted. The third ran alone with three threads and was
killed 32 minutes into its first iteration, at 90 % of it with 14,873
violations left, at 24.3 GB. That is the first attempt at the current RTL, and
it failed for memory. A second attempt has to start from placement with the
hold buffers, which cut the hold cells of the skip controller to about a third.

``plw_cand_gen`` has no routed layout at the current RTL either. ``make pnr
UNIT=plw_cand_gen`` at 368.64 MHz on revision ``c52b2ce`` synthesized 78,682
cells, made 183 hold insertions at clock tree synthesis (8,503 endpoints
below the margin, RSZ-0064) and 194 after global routing, and reached 91,039
standard cells. Its detailed router, with six threads and alone on the
machine, was killed by the kernel's out-of-memory killer at 24.4 GB at 90 % of
its first iteration, with 12,750 violations left. That is the first attempt at
the current RTL, and it failed for memory. An earlier layout on revision
``e06591f``, at 2,713 ps, was killed while its route waited for the register
block's and is not counted.

The third table holds the layouts of release 1.0, at 2,713 ps.

The rows of ``plw_report_wr``, ``plw_descramble``, ``plw_cand_gen`` and
``plw_llr_fetch`` are on revisions ``09b6a20``, ``275319a``, ``8deed04`` and
``275319a`` (release 1.0 RTL), repaired in the two steps of Flow settings (for
``plw_rate_recover`` see below), setup at the slow corner's span
and hold at reference pins. The other rows were repaired with one latency
range for both corners, the slow corner's span as the maximum and the fast
corner's as the minimum. The rows of ``plw_crc_check`` and ``plw_pm_sort``
come from an earlier run, on RTL that differed from the release 1.0 RTL only in the
skip controller, and their routed timing also used that range at both corners,
which is pessimistic for every check. The other rows time each corner with
the latency of that corner. Each row was measured on the revision before the
commit that added it: ``5dd87ce`` for ``plw_crc_check`` and ``plw_pm_sort``,
``bcc7060`` for the walker, the leaf and the partial sums of the decoder,
``d0354bf`` for ``plw_regs``, ``450924d`` for the LLR bank, the f and g
unit and ``plw_dci_extract``, and ``a080201`` for ``plw_skip_ctrl`` and
``plw_list_dec_paths``. Since those revisions only the RTL of the skip
controller and assertions, which synthesis reads with assertions ignored,
had changed by release 1.0, so every row is on the release 1.0 RTL of its
unit. Since then the second decoder core and cross-carrier scheduling changed
the RTL of ``plw_regs``, ``plw_cand_gen``, ``plw_skip_ctrl``,
``plw_rate_recover``, ``plw_dci_extract`` and ``plw_report_wr``, and the
decoder's units moved into ``plw_dec_core``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (µm²)
     - Util.
     - Hold buffers
     - WC setup
     - WC hold
     - WC TNS
     - BC setup
     - BC hold
     - BC TNS
     - DRC
     - Unrouted
     - Skew
     - Memory (GB)
     - Run time
   * - ``plw_report_wr``
     - 19,563
     - 2,255
     - 52 %
     - 5,632
     - 110.4
     - 79.4
     - 0.0
     - 317.4
     - 13.5
     - 0.0
     - 0
     - 0
     - 64.1
     - 5.1
     - 0:22
   * - ``plw_descramble``
     - 5,932
     - 607
     - 35 %
     - 211
     - 181.0
     - 80.6
     - 0.0
     - 346.6
     - 17.5
     - 0.0
     - 0
     - 0
     - 67.7
     - 2.4
     - 0:06
   * - ``plw_cand_gen``
     - 58,258
     - 7,052
     - 50 %
     - 1,774
     - 112.0
     - 76.5
     - 0.0
     - 314.4
     - 13.9
     - 0.0
     - 0
     - 0
     - 79.6
     - 14.2
     - 1:07
   * - ``plw_llr_fetch``
     - 36,439
     - 4,180
     - 48 %
     - 5,043
     - 771.0
     - 85.5
     - 0.0
     - 1202.0
     - 14.6
     - 0.0
     - 0
     - 0
     - 84.2
     - 9.8
     - 0:48
   * - ``plw_rate_recover``
     - 64,257
     - 8,933
     - 48 %
     - 2,838
     - 427.7
     - 39.2
     - 0.0
     - 1008.8
     - 1.8
     - 0.0
     - 0
     - 0
     - 118.1
     - 17.4
     - 0:34
   * - ``plw_crc_check``
     - 25,060
     - 3,026
     - 45 %
     - 245
     - 322.6
     - 30.6
     - 0.0
     - 1,001.9
     - 17.5
     - 0.0
     - 0
     - 0
     - 82.2
     - 7.4
     - 1:10
   * - ``plw_pm_sort``
     - 12,434
     - 1,428
     - 44 %
     - 197
     - 726.4
     - 24.3
     - 0.0
     - 1,122.8
     - 12.0
     - 0.0
     - 0
     - 0
     - 61.3
     - 4.3
     - 1:30
   * - ``plw_regs``
     - 42,411
     - 4,538
     - 62 %
     - 145
     - 70.6
     - 90.6
     - 0.0
     - 296.0
     - 12.6
     - 0.0
     - 0
     - 0
     - 75.9
     - 9.9
     - 2:10
   * - ``plw_list_dec_sched``
     - 4,663
     - 436
     - 44 %
     - 110
     - 558.0
     - 80.9
     - 0.0
     - 1,113.5
     - 17.3
     - 0.0
     - 0
     - 0
     - 54.3
     - 2.6
     - 0:24
   * - ``plw_list_dec_leaf``
     - 10,374
     - 1,189
     - 47 %
     - 298
     - 976.6
     - 79.4
     - 0.0
     - 1,284.8
     - 17.3
     - 0.0
     - 0
     - 0
     - 67.2
     - 3.5
     - 0:33
   * - ``plw_list_dec_psum``
     - 4,679
     - 516
     - 55 %
     - 179
     - 62.7
     - 87.5
     - 0.0
     - 273.4
     - 22.0
     - 0.0
     - 0
     - 0
     - 50.0
     - 2.0
     - 0:20
   * - ``plw_list_dec_bank``
     - 32,831
     - 3,988
     - 53 %
     - 427
     - −8.9
     - 98.3
     - −108.4
     - 212.5
     - 21.9
     - 0.0
     - 0
     - 0
     - 50.0
     - 8.2
     - 2:01
   * - ``plw_list_dec_fg``
     - 5,977
     - 590
     - 55 %
     - 0
     - −126.8
     - 111.1
     - −9,676.6
     - 206.0
     - 47.7
     - 0.0
     - 0
     - 0
     - 0.0
     - 1.3
     - 0:26
   * - ``plw_dci_extract``
     - 21,607
     - 2,186
     - 30 %
     - 483
     - 0.1
     - 83.2
     - 0.0
     - 262.5
     - 16.3
     - 0.0
     - 0
     - 0
     - 74.0
     - 6.7
     - 1:49
   * - ``plw_skip_ctrl``
     - 71,926
     - 8,749
     - 51 %
     - 2,775
     - 39.2
     - 90.0
     - 0.0
     - 280.1
     - −5.7
     - −17.7
     - 0
     - 0
     - 83.5
     - 18.2
     - 0:59
   * - ``plw_list_dec_paths``
     - 20,111
     - 2,284
     - 50 %
     - 1,997
     - −405.5
     - 74.8
     - −11,826.1
     - 68.3
     - 16.7
     - 0.0
     - 0
     - 0
     - 78.4
     - 5.7
     - 0:40

All units but ``plw_skip_ctrl``, ``plw_list_dec_bank``, ``plw_list_dec_fg``
and ``plw_list_dec_paths`` meet all checks at both corners. All nets are routed, the
router reports no DRC violation, and no setup or hold slack is negative, with
recovery and removal of ``rst_ni`` included. The port clock latency spans 34
to 163 ps at the fast corner and 65 to 280 ps at the slow corner across these
units.

``plw_list_dec_fg`` misses setup at the slow corner by 126.8 ps, from
``alpha_a_i[33]`` to ``alpha_o[34]`` through 13 cells in 620 ps. It has no
flop, and its paths get only the 20 % of the cycle that the port budgets
leave (see Decoder core laid out whole). Its second layout gave the same slack to
the tenth of a picosecond, so the miss stands after two attempts. In the
decoder the same logic lies on register-to-register paths, the narrowest of
which has 422.9 ps of slack in ``make synth``.

``plw_skip_ctrl``, with its two register-file macros, misses hold at the fast
corner by 5.7 ps (17.7 ps in total) in its first attempt, on revision
``a080201``. The worst path runs from ``issue_idx[1]`` to the read address of a
macro of ``u_cand_ram``, whose clock pin is reached through 49 ps of wire at
the end of the tree, after hold repair had been done at clock tree synthesis.
Every other check is met, with 39.2 ps of setup slack at the slow corner. Its
detailed router was first stopped by the kernel's OOM killer at 17.9 GB
beside another layout, 74 minutes into the flow, and the flow was then run
again from the global route alone with five threads. That second part is the
0:59 in the table, of which the detailed router took 54 minutes.

The second attempt, on revision ``7986405``, repaired hold to a margin of
40 ps instead of 20 ps, to cover the routed wire to the macro clock pins. At
clock tree synthesis repair found 8,128 endpoints below that margin, inserted
754 hold buffers, grew the cell area by 34.5 % and stopped 16.0 ps short of
the margin (RSZ-0064). Global routing then failed with congestion after 32
minutes of the flow (GRT-0116, 542 overflows against none in the first
attempt). The miss therefore stands after two attempts with the figures of
the first, and ``make pnr`` keeps the 20 ps margin for every unit.

The skip controller has since changed (16 trials in flight and the
``one_core`` flag of the second decoder core), and its layout with the hold
repair after global routing (see Flow settings) has no routed result. The run
of ``make pnr UNIT=plw_skip_ctrl`` went from synthesis through clock tree
synthesis on revision ``4bd7ae6`` and from global routing on ``ee075ef``,
which differ only in that repair. At clock tree synthesis hold repair found
9,716 endpoints below the margin, worst −93.2 ps at a write-data pin of a
``u_cand_ram`` macro, and made 5,287 insertions, which grew the unit from
68,202 to 103,087 cells (26.6 % more area). It stopped with −13.4 ps left on
``item_o[528]`` (RSZ-0064). After global routing the flow's repair made 40
insertions and the added repair at the fast corner's span 16, both ending
above the 20 ps margin, with 105,859 standard cells. Timed on the
global-route parasitics with each corner's span, the unit then had 20.3 ps of
hold slack at the fast corner (38.2 ps on the macro read addresses) and 95.0
ps at the slow corner, 262.5 ps of setup slack at the fast corner, and
−0.4 ps at the slow corner on ``outcome_ready_o``. Those are estimates before
routing and no routed figure.

The detailed router was stopped by the kernel's out-of-memory killer after 27
minutes, during its first iteration, at 22.9 GB with five threads and no
other layout on the machine. The release 1.0 layout of 71,926 cells peaked at
18.2 GB, and at the same memory per cell this one needs about 27 GB, more
than the build machine has. This run ended on its own and is the first
attempt at the current RTL. The route was not run again, with fewer threads
or otherwise, and the unit has no routed layout at the current RTL. An earlier start of the same
layout, whose extra hold repair set the fast span only on the minimum
analysis, was stopped in global routing and is not counted. OpenSTA captures
a hold check at the maximum analysis's late latency, so that view captured
outputs at the slow corner's span and found 1,087 endpoints down to
−119.9 ps.

The clock tree synthesis step of ``make pnr UNIT=plw_skip_ctrl`` was run
again without its repair (``SKIP_CTS_REPAIR_TIMING=1``) on a copy of the
placed database of that run, and the tree was timed as the hold repair sees
it. The table gives the endpoints below the 20 ps margin at the fast corner
and the slack they lack in total.

.. list-table::
   :header-rows: 1

   * - Path
     - Endpoints
     - Slack lacking (ps)
     - Worst slack (ps)
   * - input port to flop
     - 3,769
     - 266,981
     - −75.3
   * - input port to a ``u_cand_ram`` macro pin
     - 118
     - 9,522
     - −93.2
   * - flop to output port
     - 1,052
     - 73,538
     - −61.1
   * - flop to flop
     - 4,775
     - 74,119
     - −14.2
   * - input port to output port
     - 2
     - 136
     - −72.2

An input is launched at the clock pin with the fast corner's shortest
insertion delay (257.2 ps) plus its minimum delay of 20 ps, which the repair
lowers by 22.6 ps. Its flops are clocked up to 41 ps later, and the check adds
the 50 ps uncertainty and the 20 ps margin. An input path through its input
buffer and the enable multiplexer of a flop therefore lacks about 70 ps, and
the inputs lack most of the missing slack. The budgets are pessimistic,
because each half of a path between two units carries its own uncertainty and
tree span, but ``make pnr`` keeps them.

The worst endpoints are the macros' write pins, because the macro's Liberty
model has a hold time of 50 ps at both corners (the same file serves both),
where a flop at the fast corner needs about 12 ps. The write data, address and
enable come from ``cand_i`` and ``cand_valid_i`` through one input buffer
(24.9 ps), and the macro clock pins sit on a branch of their own at 272.7 ps.
Such a pin lacks 113 ps. A write register in the unit would not remove this,
because a flop on the same tree launches about 47 ps after its clock edge at
the fast corner and would still need 45 to 87 ps of hold delay at the macro.
The macro pins account for 2 % of the missing slack.

The outputs were captured at the latest arrival of the falling clock edge,
which no neighbouring flop uses. The span now takes the rising edge alone
(see Flow settings). The minimum output delays are then lowered by 25.5 ps
instead of 71.6 ps, and the outputs lack 25,364 ps instead of 73,538 ps.
Every hold delay was also a chain of ``BUFx2`` cells, and the repair now uses
``HB4xp67``. The same step was run again with both changes and its repair, on
another copy of that placed database.

.. list-table::
   :header-rows: 1

   * - Figure at clock tree synthesis
     - Before
     - With both changes
   * - Endpoints below the margin
     - 9,716
     - 9,684
   * - Cells added by hold repair
     - 34,885 ``BUFx2``
     - 12,710 ``HB4xp67`` and 57 ``BUFx2``
   * - Cells after the step
     - 103,087
     - 80,969
   * - Area added by hold repair
     - 26.6 %
     - 13.6 %
   * - Hold slack left in the repair's view (ps)
     - −13.4
     - 20.0
   * - Setup slack at WC, each corner at its own span (ps)
     - 12.9
     - 19.4
   * - Hold slack at BC, each corner at its own span (ps)
     - 19.6
     - 19.9

The last two rows time both databases as the routed timing does, with the span
of the rising edge and the parasitics estimated from placement. The worst
setup endpoints are the outputs ``occ_ready_o`` before and ``outcome_ready_o``
after. Of the new hold cells, 1,918 follow an input port directly, 6,788
follow a flop or a macro output and 3,960 follow other logic.

The margin, the uncertainty and the port budgets are unchanged. The unit has
not been routed with these changes, so its router memory is not measured. At
the 0.25 MB per cell of the release 1.0 layout it would need about 21 GB,
more than a layout can have beside another one.

``plw_list_dec_bank`` misses setup at the slow corner in two attempts. Its
first attempt, in the table, misses by 8.9 ps (108.4 ps total) on its read
multiplexer, from ``read_stage_i[3]`` to ``read_data_a_o[55]``. This is a path
from an input port to an output port, which gets the 20 % of the cycle that
the two 40 % port budgets leave, less the span of the unit's tree and the
uncertainty. That layout was stopped from outside in detailed routing
(37 minutes into the route) and was run again from the global route, so its run time covers only that second run. The flow's steps add up to
10,746 s (2:59). The second attempt, on revision ``f5ab84a`` with the two-step
repair, routed 29,940 cells with 7,876 hold insertions, no DRC violation and
20.9 ps of hold slack at the fast corner, and missed setup at the slow corner
by 33.8 ps (1,873.5 ps total) from ``read_row_i[1]`` to ``read_data_a_o[25]``.
Of that path's 481 ps, about 190 ps are the input buffer and the placement
buffers that spread ``read_row_i`` over the rows of the bank, and 45 ps of
the span of the tree count against it. The first attempt's figure is the best,
and the miss is listed. In the decoder the same multiplexer lies between
flops of the decoder and the f and g unit, which ``make synth`` times with
at least 422.9 ps of slack.

``plw_dci_extract`` meets every check at 20 % utilization, with 0.1 ps of
setup slack at the slow corner. Its layout was also stopped from outside in detailed
routing, after 4 minutes of routing, and was run again from the global
route. The flow's steps add up to 7,972 s (2:12).

Timed with the wider range of the repair step, the layout of
``plw_list_dec_psum`` showed −4.4 ps of setup slack at the slow corner and
−28.9 ps of hold slack at the fast corner, and timed with the latency of each
corner the same layout meets both with 62.7 and 22.0 ps.

Timing the ports against the port clock removed almost all hold buffers of
the one-range repair. ``plw_report_wr`` needed 61 instead of 10,022,
``plw_crc_check`` 245 instead of 4,854 and ``plw_pm_sort`` 197 instead of
1,236. The worst hold path of each of those layouts was a flop that drives an
output port, captured at the late edge of the span (``axi_req_o[65]`` of
``plw_report_wr`` at 13.1 ps, ``result_o[7]`` of ``plw_crc_check`` at 17.5 ps
and ``metric_o[23]`` of ``plw_pm_sort`` at 12.0 ps).

Note that the hold-buffer column counts the insertions that the flow's repair
reports (RSZ-0032), and an insertion can be a chain of several buffers. The
cells that hold repair added, read from the detailed placement before and
after each repair step, were 5,632 for ``plw_report_wr``, 2,548 for
``plw_descramble`` (211 insertions), 17,252 for ``plw_cand_gen`` (1,774
insertions) and 7,302 for ``plw_llr_fetch`` (5,043 insertions). The logs of the earlier layouts were not kept, so their cells
per insertion are not known.

With the two-step repair, ``plw_report_wr`` has 19,563 cells in all, against
20,429 with 61 insertions in its earlier layout. At clock tree synthesis 2,263
endpoints fail hold in the repair's view, worst −41.4 ps at the fast corner.
The timing of each corner with its own span, as the routed timing does it,
gives the same worst slack there, and the one-range view of the same database
gives −86.7 ps at the fast corner and −107.0 ps at the slow one. Most of these
endpoints are bits of the record buffer ``entry_record_q`` behind ``rec_i``,
whose flops lie up to 24 ps later on the tree than the flop of the shortest
delay, with the 50 ps uncertainty on top. The repair lowered the minimum
delays of the outputs by 29.6 ps and those of the inputs by 0.0 ps. In the
routed timing the worst hold path is now between two flops (``ring_full_q``
to ``waiting_full_q``, 13.5 ps at the fast corner), the outputs have at least
34.3 ps, and the worst setup path at the slow corner is the path from
``ring_reset_i`` to ``rec_ready_o`` (110.4 ps).

``plw_llr_fetch`` meets every check in 0:48 with 36,439 cells. Its worst hold
path runs between two flops, from the map stage to the walker
(``u_map/map_trial_o`` to ``u_walk/row_base_q``, 14.6 ps at the fast corner),
and its outputs have at least 40.9 ps.

``plw_cand_gen`` meets every check in 1:07, with 58,258 cells against the
40,568 instances of the flow's synthesis. Its outputs ``occ_o`` need most of
the hold delay. The repair lowered their minimum delays by 51.8 ps after clock
tree synthesis and by 42.3 ps after global routing, where the slow corner's
span in the routed timing is 65 ps wide. After clock tree synthesis it stopped with
−66.9 ps left (RSZ-0064), which the repair after global routing closed. The
worst hold path of the routed layout is between two flops of its CCE step
(``side_q`` to ``side_o``, 13.9 ps at the fast corner), and the worst setup
path is from ``cfg_i[464]`` to ``occ_o[470]`` (112.0 ps). Its detailed router
peaked at 14.2 GB.

The detailed route of ``plw_crc_check`` was stopped by the kernel's
out-of-memory killer at 90 % of its first iteration, while a gate-level build
ran beside it, and ``make pnr UNIT=plw_crc_check`` was run again from the
global route. Its run time in the table covers only that second run. The
flow's steps add up to 6,708 s (1:52), and the stopped route had run for 31
minutes before it.

``plw_descramble``, on revision ``275319a`` (release 1.0 RTL, unchanged since) with the
two-step repair, meets every check in 6 minutes, laid out for 20 % core
utilization (``PNR_PARAMS_plw_descramble``), which buffering raised to 35 %: 5,932 cells, 211 hold
buffers, 181.0 ps of setup slack at the slow corner and 17.5 ps of hold slack
at the fast corner, on a path between two flops of its Gold sequence
(``x1_q``). Its first layout, at the 40 % utilization of the other units,
stopped in global routing with congestion too high (GRT-0232), because the
unit is about 2,200 cells with 790 port bits. Two earlier layouts at 20 %,
repaired with one latency range for both corners, did not reach their end: the
first was stopped in detailed routing with 772 violations left, and the
second was stopped by the kernel's out-of-memory killer after 1 h 42 min of
detailed routing beside two other layouts and a gate-level build.

The first layout of ``plw_dci_extract``, at 40 % utilization, stopped after
4,058 s in the incremental global route that follows timing repair, with
congestion too high (GRT-0232). The 11,744 synthesized cells had grown to
19,478 placed instances, tap cells and 1,267 hold buffers included. ``make
pnr`` now lays it out at
20 % (``PNR_PARAMS_plw_dci_extract``), which meets every check (see above).

The path module ``plw_list_dec_paths`` synthesized to 96,927 cells at eight
paths, and its layout was stopped in global placement because a unit of that
size does not fit the machine beside another layout. ``make pnr`` now lays it
out at ``PNR_LIST_MAX`` paths (two by default).

At two paths it misses setup at the slow corner by 405.5 ps in two attempts,
on revisions ``a080201`` (the row above) and ``b34c4fe``, whose RTL differs
only in assertions. Both gave the same figures to the tenth of a picosecond
(the second took 0:32 and 5.4 GB). Every failing endpoint is an output port,
and the worst path runs from ``split_index_i[1]`` to ``cand_metric_o[39]``
through about 20 cells in 855 ps, where the port budgets leave about 450 ps.
Paths into the unit's flops meet setup with 483.3 ps to spare, and every
other check is met. In the decoder the same logic lies on register-to-register
paths, the narrowest of which has 422.9 ps of slack in ``make synth``.

Earlier layouts, on the RTL before the unit readies took their reset term
from state and with the port delays taken from the ideal clock, are
superseded by these. They missed fast-corner hold by 0.3 ps
(``plw_pm_sort``) and 7.4 ps (``plw_crc_check``), and ``plw_descramble``
missed slow-corner setup by 0.4 ps on the path from ``rst_ni`` to
``trial_ready_o``, which the RTL no longer has.

The first layout of ``plw_rate_recover`` failed in clock tree synthesis
after 4,004 s. Hold repair found 9,242 endpoints with hold violations, the
worst at −190.4 ps on the output ports ``ctx_info_o``, which are driven
straight from flops. It inserted 1,426 hold buffers (26 % more area), stopped
at −143.1 ps, and detailed placement then failed to place 319 instances
(DPL-0036). The unit's clock tree, with its three register-file macros, spans
238 to 323 ps at the fast corner and 337 to 466 ps at the slow corner. Repair
captures outputs at the slow corner's longest latency and launches them at the
fast corner's shortest (see Flow settings), so a flop with an early clock
needs about 190 ps of hold delay on every output bit.

The second layout, on revision ``38bb23f`` (release 1.0 RTL), meets every
check (row above). Its repair was an earlier form of the two steps of Flow
settings, from revision ``e4ab608``, which moved the maximum port delays to
the reference pins as well and did not yet lower the minimum delays. Hold
repair made 2,792 insertions after clock tree synthesis (8,979 endpoints) and
46 after global routing. The first detailed route was stopped by the kernel's
out-of-memory killer at 16.7 GB after 52 minutes, while another layout ran
beside it, and the route was run again alone from the global route with six
threads, so the run time in the table covers only that run. It converged to no
violation in five iterations and peaked at 17.4 GB. The fast-corner hold slack
of 1.8 ps, on the output ``ctx_info_o[764]``, is the thinnest of all layouts.

Where the run time goes
~~~~~~~~~~~~~~~~~~~~~~~

The flow's step logs show that the detailed router takes about two thirds of a
layout (3,648 of 5,284 s for ``plw_pm_sort`` and 1,760 of 2,637 s for
``plw_report_wr``). Global routing with its timing repair takes 12 to 15 %,
and placement about 10 %. The router is limited by processor time. With three
threads on the shared machine it used 1 h 44 min of processor time in 54
minutes for ``plw_pm_sort``. The hold buffers were the largest share that a
setting could remove, and timing the ports against the port clock shortened
``plw_pm_sort`` from 2:12 to 1:30 and ``plw_report_wr`` from 1:58 to 0:45.
The rest scales with the router's threads and the load of the machine. If you
lay out a unit on an otherwise idle machine, set ``NUM_CORES`` to the number
of cores of that machine. No check is eased to shorten a layout.
