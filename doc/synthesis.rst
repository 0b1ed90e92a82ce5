Plaster-WUS unit synthesis
==========================

``make synth`` synthesizes each unit of ``plw_top`` on its own with Yosys on
the ASAP7 standard cells and times the netlist with OpenSTA at the slow corner
against the 2,713 ps clock of ``syn/constraint.sdc``. The units are taken one
at a time because the whole design is large and its arrays belong in RAM
macros, which this step leaves as black boxes.

This is not the release flow. The release flow is ``make pnr``, which runs the
full OpenROAD flow from ``syn/config.mk`` to a routed layout at both corners,
and it is not built yet. The figures below are pre-placement estimates and
must not be read as sign-off timing.

Running it
----------

You need ``FLOW_HOME`` pointing at the OpenROAD flow, and ``yosys`` and ``sta``
on the path. Then run::

   make synth

The units are built in parallel, ``SYNTH_JOBS`` at a time (default 4). Most
units take between a few seconds and five minutes. Yosys is stopped after 30
minutes and STA after 15 minutes per unit, and a stopped unit counts as a
failure. ``SYNTH_ABC_SCRIPT`` selects the ABC script (default the flow's
``abc_speed.script``, empty for the built-in script of Yosys ``abc``).

Every output goes to ``build/synth``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``build/synth/summary.txt``
     - one line per unit with the figures of the results table
   * - ``<unit>/netlist.v``
     - mapped netlist, flops named after their register (``state_q[2]_reg``)
   * - ``<unit>/stat.txt``
     - cell count by type and area
   * - ``<unit>/timing.rpt``
     - worst setup path of the unit, port budgets included
   * - ``<unit>/internal.rpt``
     - worst setup path from a register or macro to a register or macro
   * - ``<unit>/endpoints.rpt``
     - the ten worst endpoints
   * - ``<unit>/check.txt``
     - Yosys netlist check (undriven and multiply driven nets, loops)
   * - ``<unit>/ram_macros.lib``
     - timing models of the unit's RAM black boxes

The target fails if a unit does not finish, if a report is missing or cannot
be parsed, if the netlist check reports a problem, or if any setup slack is
negative. It prints the summary table in every case.

Method
------

Each unit top is read with ``read_slang --ignore-assertions``, keeping the
hierarchy so that the RAM wrappers can be found. Processes are lowered with
the individual ``proc`` passes except ``proc_prune``. That pass takes minutes
on the constant tables of the polar code and only removes redundant
assignments, so it is left out.

Every instance of ``plw_ram_1p`` and ``plw_ram_1r1w`` is replaced by a black
box of its own (``plw_ram_1r1w_macro_0`` and so on) with the port widths of
that instance. A Liberty model is written for each box: read data is launched
218 ps after the clock, and every input has a 50 ps setup and a 13 ps hold
time to the clock. These are the figures of the ASAP7 fakeram macros, so the
read data is treated as coming from a register and the inputs as going into
one.

The rest is mapped as follows:

#. ``synth -flatten -noabc`` for the generic netlist, with arrays that stay
   outside the RAM wrappers mapped to flops
#. ``dfflibmap`` on the slow-corner sequential library
#. ``abc`` with the flow's own ``abc_speed.script`` at a delay target of
   2,713 ps, with a ``BUFx2`` driver and a 3.898 fF load, which inserts
   buffers on high-fanout nets and sizes the cells
#. tie cells, ``setundef -zero``, ``splitnets`` and ``check``

The libraries are the RVT slow-corner NLDM files that the platform gives as
``WC_NLDM_LIB_FILES`` (AO, INVBUF, OA, SEQ and SIMPLE), with the platform's
cells not to use (``*x1p*``, ``*xp*``, ``SDF*``, ``ICG*``).

OpenSTA reads the same libraries, the macro models and the netlist, and stops
if any instance has no timing model. It applies ``syn/constraint.sdc``
without its ``current_design`` line, so the unit gets the block's clock
(2,713 ps with 50 ps uncertainty) and the block's port budgets (40 % of the
cycle on every input and output). Two paths are reported per unit:

* the worst path overall, which can start or end at a unit port
* the worst internal path, from a register or macro output to a register or
  macro input

Note that a unit port is not a port of the block. The 40 % budgets are exact
for ports that reach ``plw_top`` (APB, LLR read port, AXI, power sideband) and
pessimistic for ports between units, so a violation at a port between units
must be checked against the unit on the other side before the RTL is changed.
A path from a unit input straight to a unit output gets only 20 % of the
cycle.

What is not covered
-------------------

* No placement or routing. Net delay is only the pin capacitance given by the
  library, with no wire load model and no parasitics.
* Ideal clocks. The decoder units (``plw_list_dec``, ``plw_pm_sort``,
  ``plw_crc_check``) are timed on ``clk_i`` with no clock gate insertion delay.
* RAM timing is the fixed macro figures above, not the Liberty of a chosen
  macro shape. Whether the arrays fit the available fakeram and fakeregfile
  shapes is not checked.
* Setup only, at the slow corner only. There is no hold check and no
  fast-corner run.
* Each unit is timed alone. Paths that cross units are seen only as their two
  halves against the port budgets, and ``plw_top`` itself (synchronizer and
  clock gate) is not timed.
* Reset is a false path, as the SDC states, and recovery and removal are not
  checked.

Results
-------

The rows of ``plw_regs``, ``plw_cand_gen``, ``plw_skip_ctrl``,
``plw_llr_fetch``, ``plw_descramble``, ``plw_rate_recover``,
``plw_dci_extract`` and ``plw_report_wr`` were measured one unit at a time with
``make build/synth/<unit>/done``, the step that ``make synth`` runs for each
unit, on the current RTL. The rows of the decoder units (``plw_pm_sort``,
``plw_crc_check`` and ``plw_list_dec``) come from an earlier ``make synth``
run. The clock is 2,713 ps and slack is in picoseconds. "Worst path"
includes the port budgets of the SDC, and "internal path" runs from a register
or RAM macro to a register or RAM macro.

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
     - 19,047
     - 3,922
     - 0
     - 39.9
     - ``apb_req_i[41]`` to ``apb_rsp_o[1]``
     - 1839.8
     - ``hit_count_q[0]_reg`` to ``hit_count_q[31]_reg``
   * - ``plw_cand_gen``
     - 31,425
     - 4,676
     - 1
     - 492.6
     - ``cfg_i[972]`` to ``occ_o[0]``
     - 1445.2
     - ``u_hash.c_rnti_q[1]_reg`` to ``u_hash.product_high[15]_reg``
   * - ``plw_skip_ctrl``
     - 42,886
     - 6,740
     - 1
     - 389.2
     - ``item_ready_i`` to ``outcome_ready_o``
     - 1467.0
     - ``issue_bank_reg`` to ``gen_bank[0].u_bank.issue_idx_i[6]_reg``
   * - ``plw_llr_fetch``
     - 25,463
     - 3,606
     - 0
     - 1072.5
     - ``beat_ready_i`` to ``u_pack.pack_q[143]_reg``
     - 1546.1
     - ``u_walk.starts_q[31]_reg`` to ``u_walk.ends_q[189]_reg``
   * - ``plw_descramble``
     - 2,202
     - 455
     - 0
     - 330.1
     - ``trial_ready_i`` to ``trial_ready_o``
     - 2240.8
     - ``trial_valid_o_reg`` to ``x1_q[10]_reg``
   * - ``plw_rate_recover``
     - 45,527
     - 7,156
     - 3
     - 973.5
     - ``ctx_pi_rd_addr_i[0]`` to ``ctx_pi_rd_data_o[0]_reg``
     - 1728.0
     - ``gen_acc_bank[1].u_acc_ram`` to ``gen_acc_bank[0].u_acc_ram``
   * - ``plw_pm_sort``
     - 10,736
     - 590
     - 0
     - 873.2
     - ``metric_i[132]`` to ``before_q[251]_reg``
     - 1702.7
     - ``before_q[74]_reg`` to ``metric_o[61]_reg``
   * - ``plw_crc_check``
     - 20,463
     - 2,587
     - 0
     - 923.4
     - ``payload_size_i[0]`` to ``syndrome_q[33]_reg``
     - 1402.3
     - ``read_ptr_q[0]_reg`` to ``fail_q[1]_reg``
   * - ``plw_dci_extract``
     - 12,325
     - 1,219
     - 0
     - 351.4
     - ``rec_ready_i`` to ``item_ready_o``
     - 1560.6
     - ``u_deint.offset_q[3]_reg`` to ``dci_record[326]_reg``
   * - ``plw_report_wr``
     - 12,747
     - 2,258
     - 0
     - 346.3
     - ``ctx_full_i`` to ``dec_clk_en_o``
     - 1803.6
     - ``alloc_ptr_q[5]_reg`` to ``ring_wr_ptr_o[14]_reg``
   * - ``plw_list_dec``
     - not finished
     -
     -
     -
     -
     -
     -

Every unit in the table except ``plw_list_dec`` meets 2,713 ps before
placement, through the port budgets and register to register. Every internal
path has more than 1,400 ps of slack. The narrowest internal margins are in
``plw_crc_check``, ``plw_cand_gen`` (the pipelined hashing multiply) and
``plw_skip_ctrl``. The narrowest overall figure is the APB response of
``plw_regs``, which goes from ``apb_req_i`` to ``apb_rsp_o`` in the same cycle
for a zero-wait-state access, so it gets only 20 % of the cycle.

``plw_report_wr`` had a negative port-to-port path from the ring read pointer
to the ring-full event and to ``rec_ready_o``, which returns to
``plw_dci_extract``. The ring-full flag is now registered, with the record
accepted in the same cycle counted, so neither output depends on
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

``plw_list_dec`` is about 350,000 generic gates before mapping. ABC did not
finish within the 30-minute limit with the flow's ``abc_speed.script``, and a
second run with the built-in script was stopped by the same limit. It needs a
faster mapping (for example per submodule, keeping its hierarchy) or a
smaller netlist before ``make synth`` passes.
