Synthesis
=========

Every unit is synthesized on its own by the synthesis step of the stock OpenROAD flow on ASAP7 and then timed
with OpenSTA at the slow corner. You run both with ``make synth``. Each unit has a configuration
``syn/<unit>/config.mk`` that names its top module and includes the shared settings in ``syn/common.mk``. All units
share the constraint files ``syn/constraint.sdc`` and ``syn/boundary.sdc`` and the timing script ``syn/timing.tcl``.
``make pnr`` lays the units out through the whole flow (see Layout), and ``make gls`` runs the synthesized top at
gate level (see Gate-level simulation).

Running
-------

``make synth`` runs the flow and the timing once per unit and build, then prints one table of cells, area, slack and
worst path. The target fails when a flow or timing run fails, a report is missing or has a line it cannot read, a
unit reaches 40,000 cells, a unit has negative setup slack against either SDC file, or a unit has logic after
the flip-flop of an output that the boundary budget takes as flip-flop driven (see Timing below). These
variables select the runs:

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``PKD_SYNTH_UNITS``
     - ``fe dec mf str dmap regs spad mxe pp fsc seq``
     - units to synthesize, each with its top module ``pkd_<unit>``
   * - ``PKD_SYNTH_BUILDS``
     - ``small large``
     - ``small`` (``LANES`` = 1), ``large`` (``LANES`` = 4) or both
   * - ``PKD_SYNTH_LIMIT``
     - 40000
     - cell limit per unit
   * - ``PKD_SYNTH_PERIOD``
     - 3125
     - clock period in ps that the table reports against (the SDC sets the clock)
   * - ``PKD_TOP_PARAMS``
     - empty (``ROWS 8 COLS 2`` for ``mxe``)
     - extra top-level parameters as name and value pairs, for one unit at a time
   * - ``BUILD_DIR``
     - ``build``
     - the runs go to ``$(BUILD_DIR)/synth``
   * - ``FLOW_HOME``
     - ``/opt/orfs/flow``
     - OpenROAD flow installation
   * - ``PKD_STA``
     - ``sta``
     - OpenSTA executable

A run of unit ``fe`` in the small build keeps everything in ``build/synth/fe_small/``: the flow log ``flow.log`` and
its exit code ``flow.rc``, the netlist ``results/asap7/pkd_fe/base/1_2_yosys.v``, the Yosys statistics in
``reports/asap7/pkd_fe/base/synth_stat.txt``, the library list ``libs.log``, and for each of the two timing runs
its log, exit code and figures (``timing.log``, ``timing.rc`` and ``timing.txt`` against the unit SDC,
``boundary.log``, ``boundary.rc`` and ``boundary.txt`` against the boundary SDC). The table is also written to
``build/synth/summary.txt``. A single run is ``make synth-fe-small``, and the engine at the full small array is
``make synth-mxe-small PKD_TOP_PARAMS="ROWS 32 COLS 4" BUILD_DIR=build/mxe_full``. A run takes from 2 to 15
minutes on an idle machine, most of it in ABC, so start ``make synth -j 2`` in the background and keep other
builds small while it runs.

These targets work on the runs that ``make synth`` leaves behind or on the sources alone:

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make synth-sta``
     - times every netlist again against both SDC files without synthesis, then prints the table
   * - ``make synth-breakdown``
     - counts the cells of ``mf``, ``fsc``, ``seq``, ``dmap`` and ``pp`` in the small build and of one PE by
       module and by kind, in ``build/synth/breakdown/<unit>/breakdown.txt``
   * - ``make synth-top-small``
     - synthesizes and times the whole top of the small build with ``syn/top/config.mk``, which is not in the
       default unit list because it is about 1.1 million cells at the full array

Timing
~~~~~~

``syn/timing.tcl`` reads the slow-corner (SS) standard-cell Liberty files and the macros' Liberty files, exactly the
``WC_LIB_FILES`` list of the flow, links the synthesized netlist and reads ``syn/constraint.sdc``. The clock is
ideal and the nets have no parasitics, because nothing is placed yet. The reset input ``rst_n`` is declared a false
path, because before placement it drives every asynchronous reset pin without buffers and its recovery checks mean
nothing, so only data pins are timed. The script writes these figures:

.. list-table::
   :header-rows: 1

   * - Figure
     - Meaning
   * - ``cells``, ``area``
     - instances of the flat netlist and the sum of their Liberty areas in um², macros included
   * - ``wns``
     - worst setup slack in ps over all data paths, positive when met
   * - ``tns``
     - total negative setup slack in ps, 0 when every path meets
   * - ``start``, ``end``
     - start and end pin of the worst path (a flip-flop output, an input port, a flip-flop data pin or an output port)
   * - ``depth``
     - cells on the worst path between its start and end, the start flip-flop not counted
   * - ``port_wns``, ``port_start``, ``port_end``, ``port_depth``
     - the same for the worst path that starts at an input port or ends at an output port
   * - ``flop_ports``, ``flop_logic``
     - output ports that the SDC takes as driven straight from a flip-flop, and the cells other than
       inverters, buffers and flip-flops in their fan-in (both 0 against the unit SDC)

Each netlist is timed twice. The first run uses ``syn/constraint.sdc``, whose port delays of 20 % of the period
leave most of the clock to the logic inside the unit. The second run uses ``syn/boundary.sdc``, which splits the
period between the unit that drives a port and the unit that receives it. The input delay of a port in the
receiver and the output delay of the same port in its driver add up to exactly one clock, so a path from a
register of one unit through its output logic into the first register stage of the next unit meets the period
whenever both units meet their boundary figure. A unit with a negative boundary slack must register the port of
its worst boundary path, or the whole top can miss the clock even though every unit meets it alone.

The two halves add up only because nothing lies between the units. The top level holds the unit instances, the
reset synchronizer and wires, and ``make elab`` fails when it holds any other cell. Logic that joins outputs of
several units, such as the routing of the unit events to the statistics counters and interrupts, sits in the
unit that receives them, inside its input budget.

Most ports get half the period (1,562.5 ps) on each side. A port that its driver takes straight from a
flip-flop gets 10 % (312.5 ps) as input delay in the receiver and 90 % (2,812.5 ps) as output delay in the
driver, because such a port has no driver logic for the half-period budget to cover. These ports are:

.. list-table::
   :header-rows: 1

   * - Port
     - Driver
     - Receivers
   * - every ``reg_*`` bus (configuration, control words and strobes, commit pulses, frame page)
     - ``regs``, from the active copies and control registers of ``pkd_regs_bank`` and the registers of
       ``pkd_regs_commit``
     - ``fe``, ``dec``, ``mf``, ``str``, ``fsc``, ``seq``, ``spad``, ``dmap``
   * - ``seq_primary_now`` (``reg_seq_primary`` at ``spad``)
     - ``seq``, a register of ``pkd_seq_fb``
     - ``spad``
   * - ``spad_src_hold``, ``spad_src_run``
     - ``spad``, registers of ``pkd_spad``
     - ``seq``
   * - ``seq_tag_cnt``
     - ``seq``, a register of ``pkd_seq_tag`` loaded with the saturated next fill of the tag queue
     - ``pp``
   * - ``mxe_drn_valid``, ``mxe_drn_row``, ``mxe_drn_job``
     - ``mxe``, the drain header registers of ``pkd_mxe_ctl``
     - ``pp``

The SDC selects them by name, so an input port whose name begins with ``reg_`` must be wired to one of these
register outputs at the top level, and a new port belongs in the list only when its driver is a register.
Every other port, including every ready and valid of a handshake, keeps the half-period budget.

The driver must show that nothing but wire follows the register. In the boundary run, ``syn/timing.tcl`` traces
the fan-in of every listed output port back to its flip-flops and counts each cell that is not an inverter, a
buffer or a flip-flop (``flop_logic``, with the number of listed outputs in ``flop_ports``). An ASAP7
flip-flop has only an inverted output, so an inverter always follows it, and synthesis adds buffers for the
fan-out. ``make synth`` fails a unit whose count is not 0, and the 90 % output delay checks the delay of
those inverters and buffers.

Both SDC files also bound how early a port can change. Every input may change as early as the hold
budget of the table below after the clock (``set_input_delay -min``), and every output must hold until
then (``set_output_delay -min`` of the negative budget). The budget is the smallest clock-to-output delay
of the ASAP7 flip-flops at the fast corner (``DFFHQNx1`` at the smallest input slew and load of its table)
with no wire, which is the earliest that a register of the neighbouring unit can change the port. A driver
that meets its output hold check therefore changes the port no earlier than its receiver assumes, so the hold
checks of the two units add up in the same way as the setup budgets. Both corners use the fast-corner value,
which is pessimistic at the slow corner. The synthesis timing reports setup only, and the hold checks of the
ports are those of the layout (see Layout).

The settings shared by every unit are these:

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - HDL frontend
     - ``SYNTH_HDL_FRONTEND = slang``, ``SYNTH_ARGS = -noabc``, define ``PKD_SYNTH_MACROS``
   * - Corners
     - ``CORNER = WC``, ``CORNERS = WC BC``, macro Liberty added to both corners
   * - Macros
     - the ten macros of the table below in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``,
       ``MACRO_PLACE_HALO = 2 2``, ``GDS_ALLOW_EMPTY = fake.*``
   * - Adders
     - empty ``ADDER_MAP_FILE``
   * - Clock
     - ``clk`` at 3,125 ps (320 MHz)
   * - Port delays
     - 625 ps (20 % of the period) on every input except ``clk`` and on every output. In the boundary run
       1,562.5 ps, or 312.5 ps in and 2,812.5 ps out for a port driven straight from a flip-flop
   * - Hold budget
     - 32 ps in both files, as the minimum delay of every input except ``clk`` and the hold requirement of
       every output
   * - Timing exceptions
     - ``rst_n`` is a false path in ``syn/timing.tcl`` only, for the reason given above. The SDC has none.

The engine is synthesized at a reduced array of 8 rows by 2 columns (``ROWS`` = 8, ``COLS`` = 2), because a
PE is about 3,000 cells in the flow and the small build's 32 x 4 array is then near 400,000 cells. Every
other unit is synthesized at its build size.

Clock reference and integration rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every port delay of ``syn/boundary.sdc`` is taken from the clock at one flip-flop of the unit
(``-reference_pin``), the first edge-triggered flip-flop by instance name. With the ideal clock of the
synthesis timing this changes nothing. In a layout the clock reaches that flip-flop through the unit's own
clock tree, and its arrival there is the unit's insertion delay, which ``make pnr`` reports at both corners
(see Layout results). The budgets hold at the top level under one rule:

    The top-level clock tree must bring the reference flip-flop of every unit to the same clock arrival, at
    both corners. It therefore reaches the clock port of each unit earlier by that unit's insertion delay.
    Any difference that remains between the arrivals at two units' reference flip-flops is taken from the
    setup and hold slack of the port paths between those units.

A port path is then charged only the skew between its own flip-flop and the reference of its unit, which the
unit's layout times. Budgets taken from the clock port instead would make every flip-flop driven output fit
the whole insertion delay into its 312.5 ps as well. In the engine's layout at 4 x 2 (Layout results) the
clock arrival at the reference flip-flop is larger than the setup slack of its drain header outputs, so those
outputs would fail port-referenced budgets for that reason alone.

Memory macros
-------------

Every RAM of the design sits behind ``pkd_ram_1p`` or ``pkd_ram_1r1w``. In simulation and in ``make elab``
both wrappers are a behavioural array. Only the synthesis configuration defines ``PKD_SYNTH_MACROS``, and then
a wrapper whose array holds 4,096 bits or more instantiates ``pkd_ram_1p_macro`` or ``pkd_ram_1r1w_macro``
instead, which tile ASAP7 macros. Smaller arrays stay flip-flops. The flow refuses a memory above 4,096 bits
that is not a macro, and an array of exactly 4,096 bits is much smaller as a macro.

The one-port wrapper maps to the fakeram macros and the 1R1W wrapper to the fakeregfile macros. Each name
gives depth by width.

.. list-table::
   :header-rows: 1

   * - Macro
     - Ports
     - Depth
     - Width
     - Area (um²)
   * - ``fakeram7_256x256``
     - one port
     - 256
     - 256
     - 2,751.9
   * - ``fakeram7_64x256``
     - one port
     - 64
     - 256
     - 1,517.4
   * - ``fakeram_256x128``
     - one port
     - 256
     - 128
     - 1,375.9
   * - ``fakeram_256x64``
     - one port
     - 256
     - 64
     - 688.0
   * - ``fakeram7_128x64``
     - one port
     - 128
     - 64
     - 344.0
   * - ``fakeram7_2048x39``
     - one port
     - 2048
     - 39
     - 3,353.9
   * - ``fakeram_512x8``
     - one port
     - 512
     - 8
     - 172.0
   * - ``fakeregfile_128x64``
     - 1R1W
     - 128
     - 64
     - 275.2
   * - ``fakeregfile_64x64``
     - 1R1W
     - 64
     - 64
     - 229.3
   * - ``fakeregfile_32x46``
     - 1R1W
     - 32
     - 46
     - 82.4

The one-port macros have pins ``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in`` and ``rd_out`` and no write
mask. The register files have ``wclk``, ``wen_in``, ``waddr_in``, ``wdata_in``, ``wmask_in``, ``rclk``,
``ren_in``, ``raddr_in`` and ``rdata_out``. Both clocks are tied to ``clk`` and the mask is tied high. The LEF and
Liberty files are ``$FLOW_HOME/platforms/asap7/lef/<macro>.lef`` and
``$FLOW_HOME/platforms/asap7/lib/NLDM/<macro>.lib``.

Tiling
~~~~~~

For a wrapper of ``WIDTH`` by ``DEPTH`` the tiling module tries every macro of its kind. A macro of depth
*d* and width *w* needs ceil(``WIDTH`` / *w*) columns and ceil(``DEPTH`` / *d*) rows. The module picks the
macro with the smallest total area, charging each macro 10 um² more for its halo and pin access, and on a tie
the fewer macros. The choice is a constant function of the parameters, so it costs no logic.

The low address bits address the word inside a macro and the upper bits select the row of macros, whose
``ce_in`` (or ``wen_in`` and ``ren_in``) is the only one asserted. Write data are padded with zeros to a whole
number of columns. A register keeps the row of the last read and selects its output.

Note that a macro output is undefined in the clock after an idle cycle and, for the one-port macro, shows the
old word in the clock after a write. The wrappers hold their read data until the next read, so the tiling
module registers whether a read was issued and keeps the last read word in a hold register of ``WIDTH``
flip-flops. This costs one flip-flop and one multiplexer per data bit of every mapped wrapper, 1,152 bits in
``spad`` and 32 to 256 bits per instance elsewhere.

Only the small build's hidden-layer buffer fits a single register file. Every other 1R1W array above
4,096 bits is built from ``fakeregfile_128x64`` tiles, in rows for depth and columns for width. A same-address read and write in one clock meet in one tile, which returns the
old word exactly like the behavioural wrapper. The one-port fakerams are never used for a 1R1W array, because
they cannot read and write in the same clock.

Macro models
~~~~~~~~~~~~

``rtl/common/macros/`` holds one behavioural model per macro for simulation of the tiled path. They have the
macro's exact name and pins and no parameters, because the synthesis frontend passes every parameter of a
blackboxed module on to the Liberty cell, which then fails to link. In synthesis the flow blackboxes them in
favour of the Liberty view. The models write the whole word, return the old word on a same-address write,
and drive an unknown output after an idle cycle, so a missing hold in the wrapper shows up in simulation.

The test ``ram_macro`` (``make test``) places each wrapper's behavioural array and its tiled macro path side
by side on random traffic and compares the read data on every clock once a written word has been read. It
covers eight one-port shapes and nine 1R1W shapes, a non-power-of-two depth, row tiling of every kind and about
400 same-address collisions per 1R1W shape. Its shapes include every shape of the design that maps to macros
except three of the filter: the large build's feedback line (512 x 16) and the output buffer of both builds
(66 x 64 and 264 x 16). For those, the test ``mf_model`` was built once by hand with ``PKD_SYNTH_MACROS``
defined and the macro models added, and it passed in both builds. That run is not part of ``make test``.

RAM instances
-------------

The table lists every wrapper instance of the design, with the macros of one instance.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instance
     - Wrapper
     - Small build (width x depth, bits, mapping)
     - Large build (width x depth, bits, mapping)
   * - mf
     - ``u_coef.g_bank[*].u_store``
     - 1R1W
     - 2 of 32 x 256, 8,192, 2 ``fakeregfile_128x64`` (2 rows)
     - 8 of 32 x 64, 2,048, flip-flops
   * - mf
     - ``u_in.g_bank[*].u_ring``
     - 1R1W
     - 2 of 33 x 256, 8,448, 2 ``fakeregfile_128x64`` (2 rows)
     - 8 of 33 x 64, 2,112, flip-flops
   * - mf
     - ``u_line``
     - 1R1W
     - 128 x 64, 8,192, 2 ``fakeregfile_64x64`` (2 columns)
     - 512 x 16, 8,192, 12 ``fakeregfile_32x46`` (12 columns)
   * - mf
     - ``u_out.u_pair``
     - 1R1W
     - 66 x 64, 4,224, 4 ``fakeregfile_32x46`` (2 rows, 2 columns)
     - 264 x 16, 4,224, 6 ``fakeregfile_32x46`` (6 columns)
   * - spad
     - ``g_bank[*].g_wt[*].u_wt``
     - one port
     - 4 of 256 x 256, 65,536, 1 ``fakeram7_256x256``
     - as small
   * - spad
     - ``g_bank[*].u_bias``
     - one port
     - 2 of 64 x 128, 8,192, 1 ``fakeram7_128x64``
     - as small
   * - spad
     - ``g_bank[*].u_scale``
     - one port
     - 2 of 16 x 128, 2,048, flip-flops
     - as small
   * - pp
     - ``u_hbuf.u_ram``
     - 1R1W
     - 64 x 128, 8,192, 1 ``fakeregfile_128x64``
     - 256 x 128, 32,768, 4 ``fakeregfile_128x64`` (4 columns)
   * - pp
     - ``u_obuf.g_bank[*].g_win[*].u_ram``
     - 1R1W
     - 4 of 16 x 64, 1,024, flip-flops
     - 64 of 16 x 16, 256, flip-flops
   * - seq
     - ``g_bank[*].u_store``
     - 1R1W
     - 2 of 128 x 64, 8,192, 1 ``fakeregfile_128x64`` each (banks 0 and 1, and 2 and 3, share one RAM)
     - 4 of 64 x 256, 16,384, 2 ``fakeregfile_128x64`` (2 rows)
   * - seq
     - ``u_tag.u_rec``
     - 1R1W
     - 103 x 256, 26,368, 4 ``fakeregfile_128x64`` (2 rows, 2 columns)
     - 103 x 1024, 105,472, 16 ``fakeregfile_128x64`` (8 rows, 2 columns)

The filter's W256 twiddle table is a constant table of 33 cosine and sine pairs per path (``u_twid``), which
synthesis keeps in logic.

Results
-------

The tables give every unit after synthesis and slow-corner timing, as measured by ``make synth`` with
``BUILD_DIR`` set to a folder of its own. The cell count includes flip-flops and macros, and the area includes the
macros. The slack is the setup slack before placement, with an ideal clock and no wire load, so it is an upper
bound for the slack after layout. The boundary WNS is the slack of the worst port path against
``syn/boundary.sdc`` with the port budgets of the Timing section, and depth counts the cells of a path. The
engine (``mxe``) is at 8 x 2 in both tables.

The rows do not all come from one run. The Run column gives the source of each row:

- ``new`` rows were synthesized with ``make synth-<unit>-<build>``, or their netlists timed again with
  ``make synth-sta``, against the current SDC files.
- ``earlier`` rows keep the figures of a previous run. Their netlists were not timed again, so they have no
  boundary figure under the current budgets.

The small build's ``fe``, ``dec``, ``mf``, ``mxe`` and ``dmap`` were synthesized again with
``make synth-<unit>-small`` and timed against both SDC files, and so was the large build's ``fe``. They gave
exactly the figures of their earlier rows. ``str``, ``fsc`` and ``seq`` were synthesized again in both builds
on the current RTL. The small build's ``regs`` was synthesized again with
``make synth-regs-small`` after the routing of the unit events moved into the block, while the large build's
``regs`` row is from the RTL before that move. The small build's ``pp`` and ``spad`` rows and the other
rows of the large build were not run again.

The small build's ``fe``, ``dec``, ``mf`` and ``dmap`` were synthesized and timed once more on the RTL of commit
``b740bbb`` by ``make gls-netlist``, which runs ``make synth-<unit>-small`` with ``BUILD_DIR`` set to
``build/gls``. ``dec`` and ``mf`` gave exactly the figures of their rows, so the ``dec`` row is now a new run on
the current SDC files, and ``fe`` and ``dmap`` have the new figures above. The other rows were not refreshed, because the synthesis queue of the shared
machine did not reach them.

Small build (``LANES`` = 1):

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um²)
     - WNS (ps)
     - TNS (ps)
     - Worst path (start, end, depth)
     - Boundary WNS (ps)
     - Worst boundary path (start, end, depth)
     - Run
   * - fe
     - 44,004
     - 5,701
     - 1,297
     - 0
     - ``reg_fe_cfg[90]``, ``fe_drop_low_s5$_DFF_P_/D``, 31 cells
     - 990
     - ``u_loop.fe_agc_gain_state[30]$_DFFE_PN0P_/QN``, ``fe_stat[158]``, 10 cells
     - new
   * - dec
     - 26,904
     - 4,127
     - 1,760
     - 0
     - ``fe_smp_i[0]``, ``g_stage[0].u_hb.g_out[0].g_part[0].pair0_s1[15]$_DFF_P_/D``, 18 cells
     - 823
     - ``fe_smp_i[0]``, ``g_stage[0].u_hb.g_out[0].g_part[0].pair0_s1[15]$_DFF_P_/D``, 18 cells
     - new
   * - mf
     - 99,458
     - 16,943
     - 1,288
     - 0
     - ``u_ifft.u_t6.g_path[1].u_ccm.g_w32.mf_oct_s1[4]$_DFF_P_/Q``, ``u_ifft.u_t6.g_path[1].u_ccm.g_w32.mf_ys_s2[15]$_DFF_P_/D``, 35 cells
     - 1,060
     - ``u_ifft.u_s1.mf_pos_out[1]$_DFF_PN0_/QN``, ``mf_evt_ovf[0]``, 11 cells
     - new
   * - str
     - 37,427
     - 5,309
     - 1,573
     - 0
     - ``u_lock.str_swap$_DFF_PN0_/QN``, ``u_lock.str_step_mid_l7[30]$_DFF_P_/D``, 31 cells
     - 1,317
     - ``str_idle_r$_DFF_PN0_/QN``, ``str_stat[128]``, 4 cells
     - new
   * - dmap
     - 89,381
     - 11,481
     - 1,333
     - 0
     - ``reg_dmap_cfg_p0[163]``, ``u_nvar.dmap_quot_d2[0][22]$_DFF_P_/D``, 26 cells
     - 635
     - ``fsc_desc_tab[263]``, ``u_pack.dmap_eq_ready$_DFF_PN0_/D``, 24 cells
     - new
   * - regs
     - 30,285
     - 4,421
     - 1,272
     - 0
     - ``fsc_evt_frame_drop[0]``, ``u_cnt.cnt_value[101]$_DFF_PN0_/D``, 22 cells
     - 33
     - ``u_units.u_bank_seq.bank_active[49]$_DFFE_PN0P_/QN``, ``reg_seq_cfg[49]``, 4 cells
     - new
   * - spad
     - 54,963
     - 20,248
     - 1,322
     - 0
     - ``reg_spad_cfg[64]``, ``u_cap.u_pack.spad_cap_seq[30]$_DFFE_PN0P_/D``, 22 cells
     - 157
     - ``spad_src_run$_DFFE_PN0P_/QN``, ``spad_src_run``, 2 cells
     - new
   * - mxe
     - 48,096
     - 6,101
     - 1,693
     - 0
     - ``u_ctl.mxe_job_s0[5]$_DFFE_PN0P_/QN``, ``mxe_job_ready``, 18 cells
     - 175
     - ``u_ctl.mxe_drn_row[1]$_DFF_PN0_/QN``, ``mxe_drn_row[1]``, 1 cells
     - new
   * - pp
     - 76,809
     - 9,969
     - 1,108
     - 0
     - ``mxe_drn_acc_i[96]``, ``g_lane[3].u_rq_i.pp_sum_s4[32]$_DFF_P_/D``, 31 cells
     - 170
     - ``mxe_drn_acc_i[96]``, ``g_lane[3].u_rq_i.pp_sum_s4[32]$_DFF_P_/D``, 31 cells
     - new
   * - fsc
     - 174,379
     - 23,707
     - 399
     - 0
     - ``u_pos.fsc_abs_reg[1]$_DFF_PN0_/QN``, ``u_pos.fsc_step_pend[28]$_DFF_PN0_/D``, 56 cells
     - 472
     - ``u_pos.fsc_pos_reg[5]$_DFF_PN0_/QN``, ``fsc_frame_safe``, 22 cells
     - new
   * - seq
     - 68,452
     - 11,304
     - 1,248
     - 0
     - ``dmap_dist_bank``, ``u_sched.u_fb.rep_hi_r1[20]$_DFF_P_/D``, 27 cells
     - 172
     - ``u_sched.u_fb.seq_primary_now$_DFFE_PN0P_/QN``, ``seq_primary_now``, 1 cell
     - new

Large build (``LANES`` = 4):

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um²)
     - WNS (ps)
     - TNS (ps)
     - Worst path (start, end, depth)
     - Boundary WNS (ps)
     - Worst boundary path (start, end, depth)
     - Run
   * - fe
     - 112,628
     - 14,319
     - 634
     - 0
     - ``reg_fe_cfg[89]``, ``fe_drop_acc[26]$_DFFE_PP_/D``, 39 cells
     - 668
     - ``u_loop.fe_agc_gain_state[31]$_DFFE_PN0P_/QN``, ``fe_stat[159]``, 16 cells
     - new
   * - dec
     - 30,571
     - 4,697
     - 1,755
     - 0
     - ``fe_smp_i[17]``, ``g_stage[0].u_hb.g_out[1].g_part[0].pair2_s1[15]$_DFF_P_/D``, 18 cells
     - 817
     - ``fe_smp_i[17]``, ``g_stage[0].u_hb.g_out[1].g_part[0].pair2_s1[15]$_DFF_P_/D``, 18 cells
     - new
   * - mf
     - 504,180
     - 71,068
     - 1,290
     - 0
     - ``u_ifft.u_t3.g_path[3].u_cmul.mf_k1_s2[0]$_DFF_P_/Q``, ``u_ifft.u_t3.g_path[3].u_cmul.mf_re_out[10]$_SDFF_PN1_/D``, 37 cells
     - not timed
     -
     - earlier
   * - str
     - 107,537
     - 14,919
     - 1,337
     - 0
     - ``u_nco.str_frac_s3[16]$_DFF_P_/Q``, ``u_nco.str_prod_s4[62]$_DFF_P_/D``, 38 cells
     - 1,253
     - ``str_t2_cnt[2]$_DFF_PN0_/QN``, ``str_t2_cnt[2]``, 5 cells
     - new
   * - dmap
     - 280,257
     - 35,060
     - 1,240
     - 0
     - ``reg_dmap_cfg_p0[162]``, ``u_nvar.dmap_quot_d2[1][22]$_DFF_P_/D``, 29 cells
     - 434
     - ``fsc_desc_tab[95]``, ``u_pack.dmap_eq_ready$_DFF_PN0_/D``, 29 cells
     - new
   * - regs
     - 28,594
     - 4,196
     - 1,290
     - 0
     - ``cnt_evt[54]``, ``u_cnt.cnt_value[285]$_DFF_PN0_/D``, 23 cells
     - 42
     - ``u_commit.reg_frame_page$_DFFE_PN0P_/QN``, ``reg_frame_page``, 4 cells
     - new
   * - spad
     - 55,733
     - 20,368
     - 1,224
     - 0
     - ``reg_spad_cfg[64]``, ``u_cap.u_pack.spad_cap_seq[31]$_DFFE_PN0P_/D``, 22 cells
     - 152
     - ``spad_src_run$_DFFE_PN0P_/QN``, ``spad_src_run``, 2 cells
     - new
   * - mxe
     - 48,096
     - 6,101
     - 1,693
     - 0
     - ``u_ctl.mxe_job_s0[5]$_DFFE_PN0P_/QN``, ``mxe_job_ready``, 18 cells
     - 175
     - ``u_ctl.mxe_drn_row[1]$_DFF_PN0_/QN``, ``mxe_drn_row[1]``, 1 cells
     - new
   * - pp
     - 300,528
     - 38,082
     - 921
     - 0
     - ``mxe_drn_acc_q[0]``, ``g_lane[0].u_rq_q.pp_sum_s4[31]$_DFF_P_/D``, 34 cells
     - not timed
     -
     - earlier
   * - fsc
     - 267,674
     - 36,060
     - 99
     - 0
     - ``u_sync.fsc_acq_ref[0]$_DFFE_PN0P_/QN``, ``u_pos.fsc_phase_reg[31]$_DFF_PN0_/D``, 61 cells
     - 206
     - ``u_pos.fsc_slip_s0[0]$_DFF_P_/Q``, ``fsc_frame_safe``, 27 cells
     - new
   * - seq
     - 79,185
     - 21,307
     - 708
     - 0
     - ``u_front.u_in.seq_state[1]$_DFF_PN0_/QN``, ``u_front.u_in.seq_data_run[12]$_DFFE_PN0N_/D``, 47 cells
     - 171
     - ``u_sched.u_fb.seq_primary_now$_DFFE_PN0P_/QN``, ``seq_primary_now``, 1 cell
     - new

Every unit that was run meets the 3,125 ps clock before placement against ``syn/constraint.sdc``, and no
timing exception was added. The smallest slack is that of ``fsc`` in the large build,
99 ps on its deepest path, 61 cells from the acquisition reference of ``pkd_fsc_sync`` through the flywheel
placement into the phase accumulator.
``seq`` in the large build follows with 708 ps on a 47-cell path from the state of the slip repair into its
data run. The sequencer's permission to start an episode is formed from its busy flags, which
include the record queue's read pointer, and that pointer drives the read address of the record RAM macros
with no buffer tree before placement. The repair therefore applies the permission after its chain (see the
sequencer design). Depth counts cells, and a ripple adder bit is two of them, which is why paths of 30 to 50 cells
still fit. Layout adds wire and clock-tree delay that these figures leave out.

Every port path that failed the half-period budget in the previous tables now meets the boundary run in the
units timed again:

.. list-table::
   :header-rows: 1

   * - Unit
     - Path that failed
     - Slack before (ps)
     - Change
     - Boundary WNS now (ps)
   * - ``seq`` large
     - ``reg_fsc_cfg`` to ``u_in.seq_data_run``, 45 cells
     - -623
     - the input stage takes the frame layout from registers (see the sequencer design)
     - 171
   * - ``dmap`` small and large
     - ``pp_eq_desc`` to ``dmap_eq_ready``
     - -383 and -434
     - a two-entry register slice at the input, and the pending-descriptor wait decided on the slice head
     - 635 (small), 434 (large)
   * - ``spad`` small
     - ``reg_spad_cfg`` and ``dmap_eq_ready`` to ``spad_eq_ready``
     - -542
     - a register slice on the equalized-symbol stream, so ``spad_eq_ready`` and ``spad_eq_valid`` are
       flip-flops
     - 157 (small), 152 (large)
   * - ``pp`` small
     - ``mxe_drn_valid`` to ``pp_idle``, then ``seq_tag_cnt`` to ``pp_tag_pop`` and ``mxe_drn_job`` to
       ``pp_par_rd_bank``
     - -117
     - ``pp_idle`` is a register, ``seq_tag_cnt`` is a register in ``seq``, and the drain header of ``mxe`` is
       budgeted as flip-flop driven
     - 170
   * - ``fe`` small
     - ``reg_fe_cfg`` to the impulse threshold, then ``DC_SHIFT`` to the dropout reference
     - -106
     - both factors of the threshold product and the reference shift are registered
     - 1,054

The ready path that crossed ``pp``, ``spad`` and ``dmap`` in one clock is now broken by the register slices in
``spad`` and ``dmap``, so each unit's ready is a flip-flop. ``regs`` meets the 90 % output delay on all 2,679 of
its flip-flop driven outputs with at least 33 ps, the slowest being ``reg_seq_cfg[49]`` (a bit of ``STEP``),
which also fans out to the commit checks inside the block and so has a buffer tree. ``mxe`` meets it on its 57 drain header outputs with 175 ps, and
``seq`` on ``seq_primary_now`` and ``seq_tag_cnt`` with at least 171 ps. The large build's ``pp`` and ``mf`` were not
timed again, so their boundary figures are open.

These units are over the 40,000-cell limit:

- Small build: ``fsc`` 174,379, ``mf`` 99,458, ``dmap`` 89,381, ``pp`` 76,809, ``seq`` 68,452, ``spad`` 54,963,
  ``mxe`` 48,096 at the reduced 8 x 2 array and ``fe`` 44,004.
- Large build: ``mf`` 504,180 (earlier run, before the W32 twiddle change), ``pp`` 300,528 (earlier run), ``dmap``
  280,257, ``fsc`` 267,674, ``fe`` 112,628, ``str`` 107,537, ``seq`` 79,185, ``spad`` 55,733 and ``mxe``
  48,096 at the reduced 8 x 2 array.

The largest avoidable shares are listed with the breakdowns below.

Engine at the full small array
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth-mxe-small PKD_TOP_PARAMS="ROWS 32 COLS 4" BUILD_DIR=build/mxe_full`` synthesizes the engine at the
small build's full array, so that the broadcast and drain fan-out are those of the product. It is 343,579 cells and
43,464 um² with 24,763 flip-flops, which is 2,684 cells per PE with the control and the broadcast registers. It
meets the clock with 1,723 ps of slack on a 16-cell path from the job controller (``u_ctl.mxe_job_s0[4]``) to
``mxe_job_ready``, and its boundary slack is 786 ps on the same path. Its synthesis took 40 minutes and 1.6 GB of
memory on a loaded machine. The large build's 32 x 16 array has not been synthesized. The whole small top, about 1.1
million cells by the sum of the units above, has not been synthesized either.

Layout
------

``make pnr`` takes the units of the small build through the whole stock flow on ASAP7, from synthesis through
floorplan, placement, clock tree, global and detailed routing to the final report. The runs go one at a time with
3 cores each (``PKD_PNR_CORES``), because a layout takes most of the memory of a shared machine, and each run must
stay under 40,000 cells (``PKD_PNR_LIMIT``). A run uses the unit's own ``syn/<unit>/config.mk`` through
``syn/pnr.mk``, which sets ``syn/boundary.sdc`` as the SDC and adds ``syn/pnr_corners.tcl`` to the final report.
The shared floorplan settings of ``syn/common.mk`` hold for every run (core utilization 40 %, placement density
0.60).

The SDC gives every port its boundary budget and its hold budget of the Timing section, so a unit that meets its
layout meets its share of the period at the top level, provided the top-level tree follows the integration rule
there. The flow times the asynchronous reset after the clock tree by its recovery and removal checks, and the
reset input ``rst_n`` has the boundary and hold budgets of every other port. The SDC has no timing
exception. Before the clock tree the flow times an ideal clock, and the figures of the final report
are those of the routed design with parasitics extracted by OpenRCX.

``syn/pnr_corners.tcl`` writes ``reports/asap7/<top>/base/6_pkd_corners.rpt`` with the worst setup and hold slack
of each corner (``WC`` and ``BC``), recovery and removal included, the clock insertion delays of each corner, the
name of the reference pin and the number of signal nets with two or more pins and no routed wire. The insertion
delays are the earliest and the latest clock arrival over the register and macro clock pins
(``report_clock_latency``) and the late arrival at the reference flip-flop, the one that a hold check there takes,
which is the delay that the integration rule matches.

Before it writes the report, the script reads back the port delays that the timer holds, which it writes to
``6_pkd_ports.sdc`` beside the report, and stops with an error when a port other than ``clk`` lacks a minimum or a
maximum delay. Such a port has no hold or no setup check, and the worst slack does not show that. The script also
stops when a corner has no setup or no hold path, because the worst slack would then be infinite. The report of an
earlier run is removed first, and a new one is written only when every check has run, so a stopped script leaves no
report.

``syn/pnr_report.py`` then reads that file, the router's DRC count in ``logs/asap7/<top>/base/5_2_route.json`` and
the cells, area and utilization in ``6_report.json``, and prints one table, with the three arrivals of a corner as
earliest, reference and latest. The cell count leaves out fill, tap, end-cap and antenna cells. ``make pnr`` fails
when a run is missing, a flow run fails, a report or figure is missing, a report has a line it cannot read or a
figure that is not a finite number, a run reaches the cell limit, a net is unrouted, the router leaves a DRC
violation, a slack is negative at either corner, or a unit of the design has no finished run. ``make pnr-report``
prints the table of the runs that are there, and ``make pnr-<run>`` lays out a single run in ``build/pnr/<run>/``,
keeping the flow log and its exit code beside the flow's own folders.

What is laid out
~~~~~~~~~~~~~~~~

A unit under the cell limit is laid out whole. A unit over it is laid out at a reduced size where a parameter
sets its size, or else by its largest submodules one at a time, each the top of its own run with the parameters
that the small build gives it. The engine and post-processing are laid out at reduced arrays by ``ROWS`` and
``COLS``, as in the gate-level top. The scratchpad gains little from fewer rows (50,349 cells at ``ROWS`` 8
against 54,963 at 32), because most of its logic is the loader, capture and replay, so it is laid out by
submodules like the filter, front end, frame unit, sequencer and demapper, which have no size parameter below
the small build. The filter's transforms are 42,276 cells each in ``pkd_mf_fft`` alone, so its two largest
arithmetic stages run on their own on the small build's two paths.

The cells after synthesis are those of the run's own synthesis step (``make pnr-synth-<run>``), which the
layout then starts from, except where the table names another source. ``dec``, ``str`` and ``regs`` give the
cells of ``make synth``, which runs the same flow step with the same parameters against the unit SDC, and the
runs marked "its layout run" give the synthesis step of that run. ``seq_front`` was synthesized again on
the current RTL.

.. list-table::
   :header-rows: 1

   * - Run
     - Unit
     - Top module
     - Parameters
     - Cells after synthesis
     - What it covers
   * - ``regs``
     - ``regs``
     - ``pkd_regs``
     - ``LANES`` 1
     - 30,285 (``make synth``)
     - the whole unit
   * - ``spad_cap``
     - ``spad``
     - ``pkd_spad_cap``
     - ``LANES`` 1
     - 14,226 (its layout run)
     - the capture record writer with its record assembly, buffers and ring writer
   * - ``spad_store``
     - ``spad``
     - ``pkd_spad_store``
     - ``ROWS`` 32
     - 37,924
     - both weight banks with their macros, bank parameters and read ports
   * - ``pp_8x2``
     - ``pp``
     - ``pkd_pp``
     - ``LANES`` 1, ``ROWS`` 8, ``COLS`` 2
     - 37,306
     - the whole unit at the array of the gate-level top, four of the eight requantizers
   * - ``seq_front``
     - ``seq``
     - ``pkd_seq_front``
     - ``LANES`` 1, ``BANK_WORDS`` 64, ``IDX_W`` 16
     - 34,278
     - slip repair and quantization, the memory-sourced input, the window store writer with its segment ring and
       power monitor, and the erasure and symbol record builder
   * - ``seq_sched``
     - ``seq``
     - ``pkd_seq_sched``
     - ``LANES`` 1, ``COLS`` 4, ``BANK_WORDS`` 64, ``REC_DEPTH`` 256, ``IDX_W`` 16
     - 16,744 (its layout run)
     - bank choice and fallback, the batch former and queue, batch slots and job issue, and the symbol tag queue
       with its RAM
   * - ``seq_store``
     - ``seq``
     - ``pkd_seq_store``
     - ``COLS`` 4, ``BANK_WORDS`` 64, ``REC_DEPTH`` 256, ``IDX_W`` 16
     - 19,167 (its layout run)
     - the window store RAMs, the tile fetch and row port, and the input-window capture reader
   * - ``fsc_pos``
     - ``fsc``
     - ``pkd_fsc_pos``
     - ``LANES`` 1
     - 5,385 (its layout run)
     - the frame flywheel, item tags and carrier phase, which hold the unit's deepest path
   * - ``fsc_acc``
     - ``fsc``
     - ``pkd_fsc_acc``
     - ``LANES`` 1
     - 6,986 (its layout run)
     - the block sums of the carrier loop
   * - ``fsc_vec``
     - ``fsc``
     - ``pkd_fsc_vec``
     - ``W_IN`` 24, ``TAG_W`` 17
     - 12,007
     - the vectoring CORDIC shared by the carrier loop and the correlator angle
   * - ``fsc_fine``
     - ``fsc``
     - ``pkd_fsc_fine``
     - defaults
     - 13,515 (its layout run)
     - the fine carrier frequency stage with its two reciprocals
   * - ``fsc_tree``
     - ``fsc``
     - ``pkd_fsc_tree``
     - ``N`` 128, ``W_IN`` 12, ``W_OUT`` 19
     - 9,897
     - one of the two adder trees of the unique-word correlator (the I and Q trees are the same module)
   * - ``dmap_pack``
     - ``dmap``
     - ``pkd_dmap_pack``
     - ``LANES`` 1
     - 7,429
     - the beat packer and output queue
   * - ``dmap_nvar``
     - ``dmap``
     - ``pkd_dmap_nvar``
     - ``LANES`` 1
     - 6,202
     - the noise variance and LLR scale with the table reciprocal
   * - ``fe_loop``
     - ``fe``
     - ``pkd_fe_loop``
     - ``LANES`` 1
     - 20,304 (its layout run)
     - the AGC, blanking and the DC and IQ loops
   * - ``fe_guard``
     - ``fe``
     - ``pkd_fe_guard``
     - ``LANES`` 1
     - 10,708
     - the guards and the delay line
   * - ``mf_tw256``
     - ``mf``
     - ``pkd_mf_tw256``
     - ``PATHS`` 2, ``POS_W`` 7
     - 13,981 (its layout run)
     - the W256 twiddle stage of the small build's forward transform (the inverse uses the same module)
   * - ``dec``
     - ``dec``
     - ``pkd_dec``
     - ``LANES`` 1
     - 26,904 (``make synth``)
     - the whole unit
   * - ``str``
     - ``str``
     - ``pkd_str``
     - ``LANES`` 1
     - 37,427 (``make synth``)
     - the whole unit
   * - ``mxe_4x2``
     - ``mxe``
     - ``pkd_mxe``
     - ``LANES`` 1, ``ROWS`` 4, ``COLS`` 2
     - 24,751 (its layout run)
     - the engine with its full control and drain at a 4 x 2 array
   * - ``mf_w32``
     - ``mf``
     - ``pkd_mf_rotc``
     - ``PATHS`` 2, ``POS_W`` 7, ``KIND`` 6
     - 10,155 (its layout run)
     - the W32 twiddle stage after stage 6 of the forward transform

The logic that no run covers is listed below. Its share is the unit's cells in ``make synth`` less those of its
runs, which is only a guide because a flat unit and its submodules alone do not synthesize to the same cells.

.. list-table::
   :header-rows: 1

   * - Unit
     - Not laid out
     - Reason
   * - ``fe``
     - the sample datapath of ``pkd_fe`` (stages 0 to 7 with the loop corrections), the dropout detector and the
       input-idle timeout, about 13,000 cells
     - logic of the unit's own top module, which no run can take without its submodules
   * - ``fsc``
     - the unique-word correlator ``pkd_fsc_corr`` apart from its adder tree (with ``pkd_fsc_det``), the logic
       of the carrier loop ``pkd_fsc_car`` outside its submodules, the rotator ``pkd_fsc_rot``, the backup
       measurement ``pkd_fsc_shd`` with its rotator ``pkd_fsc_shd_rot``, ``pkd_fsc_sync``, ``pkd_fsc_snr``, ``pkd_fsc_desc``, ``pkd_fsc_out``, ``pkd_fsc_ref`` and the logic of
       ``pkd_fsc``
     - the correlator is 54,772 cells with its two trees and its peak detector ``pkd_fsc_det``, about 35,000 of
       them outside the trees and most of those the 128-entry history of its own module. The carrier loop is
       55,070 cells, about 30,000 of them its own logic. Each needs an RTL split before that logic can be laid
       out. The smaller modules have no run yet.
   * - ``seq``
     - ``pkd_seq_geo`` and the logic of ``pkd_seq``
     - logic of the unit's own top module (the three runs sum to 72,017 cells against 68,452 for the unit, ``seq_sched`` on earlier RTL)
   * - ``pp``
     - the requantizers and output buffer columns beyond 8 x 2
     - the same modules, laid out at the reduced array
   * - ``spad``
     - the loader ``pkd_spad_load`` with its image check, ``pkd_spad_src``, ``pkd_spad_rd``, ``pkd_spad_run``,
       ``pkd_spad_arb``, the register slice and the logic of ``pkd_spad``
     - no run yet for these modules, which are smaller than the two that have one
   * - ``dmap``
     - the lane ``pkd_dmap_lane``, ``pkd_dmap_build``, ``pkd_dmap_dist``, the pipes, the register slice and the
       logic of ``pkd_dmap``
     - the lane is about 72,000 cells in one module (see Where the cells go), so it needs an RTL split, for
       example into its distance and minimum stages, before it can be laid out. The smaller modules have no run
       yet.
   * - ``mf``
     - every stage of the filter but the two twiddle stages
     - each transform is over the limit alone, and its other stages have no run yet

A submodule run takes the same ``syn/boundary.sdc`` as a unit, so every input and output port has the
half-period budget. The submodule ports that the unit wires straight to its own ports keep their names, so the
``reg_*`` inputs from the register block, the sequencer's ``seq_tag_cnt`` and ``seq_primary_now`` outputs and
its ``spad_src_hold`` and ``spad_src_run`` inputs keep their flip-flop budgets. No SDC change was needed. Note
that the budget on a port between two submodules of one unit is an assumption of the run, not the unit's own
timing. Those paths are timed whole by the unit's synthesis and timing run (``make synth``), and the inputs of
``pkd_spad_cap`` that the scratchpad slices from ``reg_spad_cfg`` get the stricter half-period budget because
they do not carry the ``reg_`` name.

``PKD_PNR_RUNS`` lists the runs with the riskiest first, so that a failing layout shows early. Risk is read from
the unit's synthesis timing in the Results tables, then from the cell count and the macros to place. The order
of the table is that of the list. ``regs`` comes first, with 33 ps of boundary slack on its 2,679 flip-flop
driven outputs. The scratchpad, post-processing and sequencer runs follow, with 157 to 170 ps of boundary slack,
macros and up to 37,924 cells. Then come the frame unit, whose position counter holds its deepest path, the
demapper and the front end, the filter's W256 twiddle, ``dec`` and ``str``, and last the two runs that have
already passed.

``make pnr-synth`` runs only the synthesis step of every run and prints the cells against the limit, and
``make pnr-synth-report`` prints that table again. Both fail on a run that is missing, failed or at the limit.
``make pnr`` and ``make pnr-report`` also fail when a run has a rule in ``mk/pnr.mk`` but is not in
``PKD_PNR_RUNS``, so no defined run drops out of the check.

Layout results
~~~~~~~~~~~~~~

The runs below were laid out on this tree with the hold budgets and the reference-pin budgets of the Timing
section, each by its own ``make pnr-<run>`` with 4 cores (``PKD_PNR_CORES=4``). ``make pnr-report`` gives
their figures. The clock columns give the three clock arrivals of each corner in ps after the clock port, as
earliest, reference flip-flop and latest.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Area (um²)
     - Utilization
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Clock WC
     - Clock BC
     - DRC
     - Unrouted nets
   * - ``mxe_4x2``
     - 24,334
     - 3,229
     - 40.9 %
     - 126 ps
     - 22 ps
     - 230 ps
     - 19 ps
     - 163 / 184 / 191
     - 95 / 110 / 115
     - 0
     - 0
   * - ``mf_w32``
     - 9,873
     - 1,275
     - 40.3 %
     - 753 ps
     - 16 ps
     - 1,194 ps
     - 19 ps
     - 114 / 133 / 136
     - 62 / 76 / 79
     - 0
     - 0
   * - ``mf_tw256``
     - 13,638
     - 1,767
     - 40.6 %
     - 298 ps
     - 15 ps
     - 996 ps
     - 18 ps
     - 118 / 130 / 136
     - 67 / 74 / 80
     - 0
     - 0
   * - ``dec``
     - 27,749
     - 4,338
     - 42.2 %
     - 662 ps
     - 34 ps
     - 1,134 ps
     - 23 ps
     - 195 / 214 / 225
     - 114 / 128 / 136
     - 0
     - 0
   * - ``regs``
     - 37,994
     - 5,014
     - 45.4 %
     - 82 ps
     - 19 ps
     - 211 ps
     - 18 ps
     - 207 / 231 / 240
     - 123 / 137 / 144
     - 0
     - 0
   * - ``str``
     - 37,674
     - 5,482
     - 41.4 %
     - 1,040 ps
     - 9 ps
     - 1,316 ps
     - 17 ps
     - 202 / 215 / 234
     - 119 / 129 / 141
     - 0
     - 0
   * - ``fsc_pos``
     - 6,898
     - 823
     - 48.1 %
     - 278 ps
     - 16 ps
     - 814 ps
     - 22 ps
     - 134 / 155 / 162
     - 68 / 76 / 83
     - 0
     - 0
   * - ``dmap_nvar``
     - 6,242
     - 796
     - 41.5 %
     - 341 ps
     - 16 ps
     - 983 ps
     - 19 ps
     - 111 / 133 / 136
     - 61 / 74 / 77
     - 0
     - 0
   * - ``dmap_pack``
     - 7,058
     - 1,016
     - 40.9 %
     - 667 ps
     - 56 ps
     - 1,168 ps
     - 22 ps
     - 120 / 133 / 138
     - 66 / 74 / 78
     - 0
     - 0
   * - ``fe_guard``
     - 10,255
     - 1,601
     - 41.3 %
     - 479 ps
     - 22 ps
     - 1,059 ps
     - 21 ps
     - 155 / 176 / 178
     - 86 / 99 / 101
     - 0
     - 0
   * - ``fsc_tree``
     - 11,313
     - 1,488
     - 44.5 %
     - 687 ps
     - 64 ps
     - 1,155 ps
     - 26 ps
     - 114 / 133 / 135
     - 62 / 74 / 77
     - 0
     - 0
   * - ``fe_loop``
     - 20,679
     - 2,601
     - 41.5 %
     - -0.13 ps
     - 0 ps
     - -0.1 ps
     - 0 ps
     - 148 / 165 / 171
     - 85 / 96 / 100
     - 0
     - 0
   * - ``fsc_vec``
     - 11,530
     - 1,506
     - 40.4 %
     - 734 ps
     - 15 ps
     - 1,185 ps
     - 18 ps
     - 122 / 141 / 148
     - 70 / 81 / 86
     - 0
     - 0
   * - ``spad_cap``
     - 14,741
     - 2,361
     - 42.1 %
     - -607 ps
     - 45 ps
     - -288 ps
     - -1 ps
     - 173 / 195 / 203
     - 98 / 109 / 118
     - 0
     - 0
   * - ``seq_sched``
     - 18,727
     - 4,167
     - 42.2 %
     - -287 ps
     - 20 ps
     - -135 ps
     - 2 ps
     - 176 / 218 / 224
     - 102 / 128 / 148
     - 0
     - 0
   * - ``seq_store``
     - 18,760
     - 3,225
     - 41.3 %
     - -293 ps
     - 20 ps
     - -134 ps
     - 1 ps
     - 196 / 219 / 222
     - 112 / 128 / 148
     - 0
     - 0
   * - ``fsc_fine``
     - 13,729
     - 1,681
     - 42.1 %
     - -113 ps
     - 25 ps
     - 556 ps
     - 23 ps
     - 117 / 137 / 140
     - 66 / 78 / 82
     - 0
     - 0
   * - ``fsc_acc``
     - 8,045
     - 1,226
     - 44.5 %
     - 764 ps
     - 23 ps
     - 1,186 ps
     - 22 ps
     - 122 / 143 / 148
     - 67 / 80 / 85
     - 0
     - 0

The engine's worst setup path is a drain header output (``mxe_drn_row``) against its 90 % output delay, and its
worst hold path is a drain header output against its hold requirement at the fast corner. Its worst hold
path from an input is the reset removal check from ``rst_n`` (43 ps at WC, 36 ps at BC). The reference flip-flop
is ``g_pe_row[0].g_pe_col[0].u_pe.mxe_pe_acc_im[0]``. The run took 92 minutes on a loaded machine, 26 of them in
the detailed router's pin access, and the router needed about 7 GB.

The W32 twiddle's worst hold path at both corners is the reset removal check from ``rst_n`` (16 ps at WC), its
worst output hold is 22 ps at BC and its worst hold from a data input is 42 ps at BC. It took 23 minutes and
4 GB.

The W256 twiddle's run took 73 minutes and about 5 GB, and ``dec`` 75 minutes and about 9 GB, both beside
other work on the machine. The reference flip-flop of ``dec`` is ``dec_map_base[0]`` and that of the W256
twiddle ``g_path[0].mf_cd_s1[0]``.

``regs`` took 154 minutes with 4 cores beside other work on the machine, 97 of them in detailed routing, and
about 11.5 GB. Its reference flip-flop is a flip-flop with a generated name (``_49876_``) in the final
netlist, and it was laid out with the corner script that checks the port delays.

``str`` was laid out twice on the current RTL of timing recovery. The first run was stopped by the machine's
out-of-memory killer in detailed routing while a CI run shared the machine, and the second resumed the flow
from the global route of the first and finished detailed routing in 86 minutes with about 12 GB. Its reference
flip-flop is ``g_lane[0].u_farrow_i.str_a1_s6[0]``.

``fsc_pos`` was laid out on the current RTL of the tagging stage in 26 minutes with 3 cores and about
2.8 GB, with its own port budgets in ``syn/boundary.sdc``. Its inputs from registered fields of
``pkd_fsc``, from the lock state and acquisition of ``pkd_fsc_sync`` and from the frequency and phase-step
registers of the carrier loop come straight from flip-flops and get the flip-flop budget, and its
``fsc_sym_*`` outputs, which the correlator registers after its 8-bit quantizer and the backup
measurement registers as they arrive, get an output delay of 20 % of the period. With the plain 50/50
split the tag logic between such ports was charged twice, and an earlier layout failed setup by
1,096 ps on the path from ``fsc_frame_len_r`` to ``fsc_sym_tag``. The run was laid out before the
inputs from the lock state and the carrier loop joined that list, and then timed again by
``make pnr-retime-fsc_pos`` against the current SDC, which gives the figures above. Against the SDC of the layout itself the worst setup path ran from
``fsc_acq_ref`` through the flywheel placement and the phase-step deferral to ``fsc_step_pend`` (-780 ps),
and the worst path against the current SDC was not printed. Its reference flip-flop is
``fsc_abs_reg[0]``. Inside the unit these paths are register to register and ``make synth`` of ``fsc``
times them whole.

``dmap_nvar``, ``dmap_pack``, ``fe_guard``, ``fsc_tree`` and ``fe_loop`` were laid out one after the other
with 4 cores, in 9 to 40 minutes each, and their detailed routers needed 3.1 to 6.7 GB. The first four meet
every slack at both corners. ``fe_loop`` fails setup by 0.13 ps at both corners on a path with no logic:
``pkd_fe_loop`` passes the input ``fe_drop_pwr`` straight to its status output ``fe_stat``, and the boundary
split gives such a feed-through no time at all, so its wire alone fails. Its hold slack is 0 ps for the same
reason. The other paths of the run meet the clock. Moving that field of the status bus into ``pkd_fe``, or a
budget of its own for the feed-through, would let the run pass, and neither is done yet.

``fsc_vec`` (24 minutes, 4.5 GB), ``spad_cap`` (32 minutes, 5.9 GB) and ``seq_sched`` (37 minutes, 7.8 GB)
were laid out on the RTL of this tree with 4 cores. ``fsc_vec`` meets every slack. ``spad_cap`` and
``seq_sched`` fail setup on paths that are combinational from an input to an output of the submodule
(``spad_cap_step`` to ``spad_cap_ready``, -607 ps, and ``spad_load_req_bank`` to ``seq_bank_used``, -287 ps),
which the boundary split charges at both ends, as it did ``fsc_pos`` and ``fe_loop``. ``spad_cap`` also fails
hold by 0.96 ps at the fast corner on the write of its data buffer macro from ``spad_cap_data_wr_ptr``, a
flip-flop to macro path inside the run, which the flow's hold repair left short.

``seq_store`` (45 minutes, 7.1 GB) fails setup by 293 ps on the combinational path from its input
``geo_k4`` to its output ``seq_ps_take``, for the same reason as ``seq_sched``. ``fsc_fine`` (32 minutes,
4.7 GB on an earlier RTL) and ``fsc_acc`` (17 minutes, 3.4 GB) were laid out, and ``fsc_acc`` meets every
slack on the current RTL. ``fsc_fine`` met every slack on the RTL before the +1-symbol word sum of the
unique-word pair (79 ps). Laid out again on the current RTL in 50 minutes with 2 cores beside a CI run, it
fails setup at the slow corner: -115 ps against the SDC of the layout, on the path from the input
``fsc_fine_omega`` through the product of the loop frequency and the pair lag to ``fsc_fine_wlo_m1``, and
-113 ps when timed again by ``make pnr-retime-fsc_fine`` after that input took the flip-flop budget of
the loop's frequency register, on a path that the retiming did not print. It was not run again. ``fsc_fine`` takes port budgets of its own in
``syn/boundary.sdc``: its angle, tag and slope inputs come from the shared CORDIC's registered results
through a gate or a subtract in the carrier loop, and its stage, word, anchor and answer-taken outputs reach
the loop's update registers through a few gates, so both get 25 % of the period. With the plain split, an
earlier layout of the same module failed setup by 361 ps on the path from ``fsc_fine_desc`` to
``fsc_fine_anchor``, which that split leaves no time at all.

The engine and W32 twiddle layouts predate the port-delay check of ``syn/pnr_corners.tcl``. The script with the
check was run again on a copy of each final database, its constraints and its parasitics, loaded outside the
flow as the final report step loads them. Every port but ``clk`` had both delays, and the reports were the
same as those of the flow. The W256 twiddle and ``dec`` were laid out with the corner script before the check
and timed again with it by ``make pnr-retime-<run>``, which found both delays on every port but ``clk`` and
gave the same report for the W256 twiddle and the worst setup and hold slacks of the flow's final metrics
for ``dec``.

Every other run of the table above has been synthesized under the cell limit but has no finished layout, and
``fe_loop``, ``spad_cap``, ``seq_sched``, ``seq_store`` and ``fsc_fine`` fail, so ``make pnr`` fails.

Gate-level simulation
---------------------

The gate-level runs use the small build's top with the engine at an 8 x 2 array (``ROWS`` 8, ``COLS`` 2),
because the full small array alone is 343,579 cells. The netlist is put together from the unit netlists rather
than synthesized flat. ``make gls-netlist`` synthesizes every unit with the flow exactly as ``make synth`` does,
with ``ROWS`` 8 and ``COLS`` 2 given to ``seq``, ``mxe``, ``pp`` and ``regs`` and ``ROWS`` 8 to ``spad``, in
``build/gls/synth/``. It then synthesizes ``pkd_top`` with the units as black boxes (``syn/top/config.mk`` with
``PKD_TOP_SHELL`` set), which leaves the cells of the reset synchronizer, and appends the unit netlists to it in
``build/gls/pkd_top_gl.v``. Synthesis writes the parameters of
each black-box instance, which the flat unit netlists no longer have, so the target removes those lists. A unit
whose netlist already exists is not synthesized again.

The targets below read that netlist or the unit netlists. The cell models are the platform's RVT models and
``empty.v`` in ``$FLOW_HOME/platforms/asap7/verilog/stdcell/``, and the macros use the models in
``rtl/common/macros/``.

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make gls-netlist``
     - synthesizes the missing unit netlists and the top, and links them
   * - ``make gls`` or ``make gls-reset``
     - starts the netlist from unknown state in Icarus, holds ``rst_n`` low for 16 clocks with every input idle
       and known, and checks 18 control bits on each of the 256 clocks after the release
   * - ``make gls-reset-rtl``
     - runs the same bench on the RTL at the same array, so that a fix can be checked without synthesis
   * - ``make gls-test``
     - runs the top-level test below on the whole netlist in Verilator
   * - ``make gls-test-unit-<unit>``
     - runs the same test on the RTL top with the netlist of one unit in place of its RTL
   * - ``make gls-test-units``
     - runs ``gls-test-unit-<unit>`` for every unit of ``PKD_GLS_TEST_UNITS`` (all eleven by default), one at a
       time
   * - ``make gls-test-rtl``
     - runs the same test on the RTL at the array of the netlist

The reset bench (``dv/gls/tb_gls_reset.v``) checks every valid and ready of the AXI4-Lite, AXI4 and AXI4-Stream
ports that the top drives, the AXI4-Lite responses (``s_axil_bresp``, ``s_axil_rresp``), ``m_axi_wlast``,
``m_axis_llr_tlast`` and ``irq``. It prints each unknown value with its clock and fails on any X or Z. Every
target fails when its netlist or sources are missing, and none of them but ``make gls-netlist`` starts
synthesis.

Top-level test
~~~~~~~~~~~~~~

The top-level test (``dv/gls/tb_gls_top.sv``) is a short form of ``top_e2e`` that fits the 8 x 2 array.
``dv/gls/gen_top.py`` fits a one-layer network of 48 inputs and 8 outputs in the Python model, as ``top_e2e``
does, and writes its bank image, 11 clean QPSK frames of 512 symbols at 4 samples per symbol and 30 dB Es/N0
with one more that flushes the chain, and the frames' labels. The bench configures the timing step, the filter
coefficients, the frame layout and the sequencer with ``STEP`` 8, loads the image into both banks through the
AXI4 manager, and plays the frames with ``tready`` low on 10 % of clocks in runs of up to 64. It passes when 3
frames have been checked with every hard decision right and no symbol erased after the first checked frame,
with timing and frame lock set and ``FRAME_LOST`` at 0. The first frame of LLRs is frame 7 of the file, and the
test ends after about 27,500 clocks of 3.125 ns.

The Verilator runs start from random initial state (``--x-initial unique``), because Verilator has no X. The
per-unit run keeps the RTL top, which passes its parameters to the unit, and the flat netlist has none, so that
run is built with ``-Wno-PINNOTFOUND``.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Run
     - Netlist
     - Result
     - Build and run
   * - ``make gls-reset-rtl``
     - none, RTL at 8 x 2
     - pass, every control output known on 256 clocks after reset
     - 9 s in Icarus
   * - ``make gls-test-rtl``
     - none, RTL at 8 x 2
     - pass, 3 frames, 2,328 bits, 0 wrong, 0 erased
     - 2 min to build, 5 s to run
   * - ``make gls-test-unit-dec``
     - ``pkd_dec`` of ``make gls-netlist``, 26,904 cells, in the RTL top
     - pass, 3 frames, 2,328 bits, 0 wrong, 0 erased
     - 26 min to build with 2 jobs on a loaded machine and 0.9 GB, 57 s to run
   * - ``make gls-test``
     - whole netlist, about 645,000 cells
     - not run
     - see below
   * - ``make gls``
     - whole netlist
     - not run on this tree
     - see below

``make gls-test`` has not been run because it does not fit the shared machine. Verilator built the 26,904-cell
``dec`` netlist in 26 minutes with 0.9 GB, and its build time and memory grow with the cell count, so the whole
netlist of about 645,000 cells needs about 24 times as much, near 20 GB and many hours, on a machine of 24 GB
that runs a layout beside it. The per-unit runs cover every netlist with the same test at a cost that grows only
with the largest unit (``fsc``, about 4.4 times ``dec``). Only ``dec`` has been run so far.

The earlier netlist of 644,782 cells failed ``make gls``. Every valid, every ready and ``irq`` were known from the
first clock after the release, but six bits stayed unknown on all 256 clocks because their registers had no reset
and were written only with the first transfer. Each of them was qualified by its valid, so no transfer was
wrong.

.. list-table::
   :header-rows: 1

   * - Output
     - Register
     - Unit
   * - ``s_axil_bresp[1:0]``, ``s_axil_rresp[1:0]``
     - ``fifo_entry`` of the response FIFOs (``pkd_regs_fifo`` in ``pkd_regs_axi``)
     - ``regs``
   * - ``m_axi_wlast``
     - ``spad_cap_wq[0]`` of ``pkd_spad_cap_write``
     - ``spad``
   * - ``m_axis_llr_tlast``
     - ``dmap_out`` of ``pkd_dmap_pack``
     - ``dmap``

These registers are reset now, and ``make gls-reset-rtl`` passes on this tree. The netlist has not been rebuilt
since. On this tree the unit synthesis of ``make gls-netlist`` has finished for ``fe``, ``dec``, ``mf``, ``regs``,
``dmap``, ``str``, ``mxe``, ``seq`` and ``spad``, and ``pp``, ``fsc`` and the top were not reached, because each
unit synthesis took 1 to 30 minutes on the shared machine. ``make gls`` therefore has not been run on a netlist
with the fixes.

Where the cells go
------------------

``make synth-breakdown`` reads a unit with ``read_slang`` exactly as the flow does and runs the coarse synthesis
steps without flattening. It then maps one kind of cell at a time to the ASAP7 slow-corner cells with ABC and
counts the cells of every module after each step. The kinds are, in this order: flip-flops with the gates that
dfflibmap adds for their enables and synchronous resets, adders, subtractors, comparators and multipliers, then
multiplexers and shifters (including the read multiplexers of the small memories that become flip-flop arrays),
and last everything else. The enable and reset gates are counted with the multiplexers. A RAM wrapper is charged
to the module that instantiates it. The tables below give one row per source module summed over its instances,
with the modules under 2 % of the unit folded into one row.

Because the hierarchy is kept, constants do not propagate into submodules and ABC runs without a delay target, so
the totals differ from the flat flow result by up to 20 %. Use these tables for the shares and the Results tables
for the totals.

Filter
~~~~~~

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Cells
     - Flip-flops
     - Adders and multipliers
     - Multiplexers
     - Other
     - Macros
   * - ``pkd_mf_cmul3``
     - 6
     - 35,940
     - 1,380
     - 33,852
     - 576
     - 132
     - 0
   * - ``pkd_mf_ccm``
     - 12
     - 32,926
     - 3,144
     - 12,600
     - 4,224
     - 12,958
     - 0
   * - ``pkd_mf_sdf``
     - 28
     - 20,948
     - 4,864
     - 12,166
     - 2,940
     - 978
     - 0
   * - ``pkd_mf_in``
     - 1
     - 5,648
     - 410
     - 156
     - 4,284
     - 798
     - 0
   * - Other modules
     - 
     - 9,904
     - 2,087
     - 2,122
     - 5,262
     - 416
     - 17
   * - Total
     - 
     - 105,366
     - 11,885
     - 60,896
     - 17,286
     - 15,282
     - 17

The filter's cells are mostly arithmetic. The three-multiply products of 17 x 17 bits (``pkd_mf_cmul3``) for the
W256 twiddle and the coefficient are about 6,000 cells each. The twiddles (``pkd_mf_ccm``) count the carry-save rows
of the W32 twiddle as other logic, because they are written as gates. The feedback lines of stages 3 to 7
(``pkd_mf_sdf``) stay flip-flops because each line is under the wrapper's 4,096-bit limit, and they hold most of
the unit's flip-flops.

The shared stage 1 line (``u_line``), the paired output buffer (``u_out.u_pair``), the pre-added W8 twiddle and the
folded 33-angle W256 table replaced earlier forms of the same blocks. Each was compared with the earlier RTL on
200,000 and 100,000 random words with full-scale corner values in an Icarus run, which is not a make target, and the
filter tests ``mf_sqnr``, ``mf_stream``, ``mf_model`` and ``mf_model_corner`` pass. The octant-folded W32 twiddle
replaced the form that built all nine constant products and then selected four. It was compared with the earlier RTL
on 4,000,000 random words and exponents with full-scale corner values in a Verilator run, which is not a make target
either, and the four filter tests pass in both builds. It took the small build's filter from 108,229 to 99,458 cells
in ``make synth-mf-small``.

Frame sync and carrier recovery
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Cells
     - Flip-flops
     - Adders and multipliers
     - Multiplexers
     - Other
     - Macros
   * - ``pkd_fsc_corr``
     - 1
     - 40,060
     - 5,945
     - 9,214
     - 20,978
     - 3,923
     - 0
   * - ``pkd_fsc_car``
     - 1
     - 25,795
     - 1,791
     - 19,376
     - 4,246
     - 382
     - 0
   * - ``pkd_fsc_tree``
     - 3
     - 21,714
     - 2,436
     - 19,278
     - 0
     - 0
     - 0
   * - ``pkd_fsc_vec``
     - 2
     - 19,179
     - 1,399
     - 14,762
     - 3,008
     - 10
     - 0
   * - ``pkd_fsc``
     - 1
     - 15,477
     - 2,081
     - 3,877
     - 6,588
     - 2,931
     - 0
   * - ``pkd_fsc_rot``
     - 1
     - 8,196
     - 593
     - 6,447
     - 1,131
     - 25
     - 0
   * - ``pkd_fsc_fine``
     - 1
     - 5,827
     - 321
     - 3,774
     - 1,662
     - 70
     - 0
   * - ``pkd_fsc_snr``
     - 1
     - 3,767
     - 256
     - 1,951
     - 1,491
     - 69
     - 0
   * - Other modules
     - 
     - 876
     - 395
     - 91
     - 217
     - 173
     - 0
   * - Total
     - 
     - 140,891
     - 15,217
     - 78,770
     - 39,321
     - 7,583
     - 0

The table was measured before the latest area changes of the unit. Since then the correlator energy is a running
sum instead of the third adder tree, the correlator angle is taken by the CORDIC of the carrier loop instead of a
second ``pkd_fsc_vec``, and the loop multipliers are 17 x 16 bits instead of 32 x 32. The peak test and the block
sums now sit in ``pkd_fsc_det`` and ``pkd_fsc_acc``, which the table counts in ``pkd_fsc_corr`` and
``pkd_fsc_car``. The backup candidates, the pilot test (``pkd_fsc_pil``) and the slip and erasure-mark rules
then raised the unit from 119,203 to 153,565 cells in the small build (``make synth-fsc-small``), and the
backup measurement (``pkd_fsc_shd`` with its own rotator, 13,758 cells in the small build when synthesized
alone), the unique-word pair, its +1-symbol word sum and the landing step of the fine stage to 174,379. Which modules took the
growth in the unit was not measured, because ``make synth-breakdown`` was not run again. The unique-word correlator (``pkd_fsc_corr``) was the
largest block. Its 128-entry history keeps 12-bit differential products and energies, and most of its cells are
the multiplexers that shift the history and mask it with the programmable word length. Two full adder trees over
the history (``pkd_fsc_tree``) follow it.

Sequencer
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Cells
     - Flip-flops
     - Adders and multipliers
     - Multiplexers
     - Other
     - Macros
   * - ``pkd_ram_1r1w`` in ``pkd_seq``
     - 4
     - 74,224
     - 16,640
     - 0
     - 57,196
     - 388
     - 0
   * - ``pkd_seq_era``
     - 1
     - 22,951
     - 2,611
     - 572
     - 18,652
     - 1,116
     - 0
   * - ``pkd_seq_in``
     - 1
     - 9,334
     - 1,022
     - 949
     - 6,344
     - 1,019
     - 0
   * - ``pkd_ram_1r1w`` in ``pkd_seq_cap``
     - 1
     - 8,627
     - 1,799
     - 0
     - 6,507
     - 321
     - 0
   * - ``pkd_seq_fb``
     - 1
     - 7,556
     - 675
     - 1,707
     - 3,770
     - 1,404
     - 0
   * - ``pkd_seq_bat``
     - 1
     - 6,419
     - 845
     - 698
     - 4,090
     - 786
     - 0
   * - ``pkd_seq_tile``
     - 1
     - 5,199
     - 740
     - 734
     - 3,522
     - 203
     - 0
   * - ``pkd_seq_pwr``
     - 1
     - 5,182
     - 516
     - 2,993
     - 1,652
     - 21
     - 0
   * - Other modules
     - 
     - 14,823
     - 2,342
     - 3,902
     - 7,764
     - 811
     - 4
   * - Total
     - 
     - 154,315
     - 27,190
     - 11,555
     - 109,497
     - 6,069
     - 4

This breakdown was taken before the window store moved into RAMs. Half of the sequencer was then its window
store, whose four banks of 64 x 64 bits (``g_bank[*].u_store``) the wrapper kept as 16,384 flip-flops with their
read multiplexers. The banks now share two 128 x 64 register files (see RAM instances), which brings the unit to
the 67,597 cells of an earlier run. The erasure stage (``pkd_seq_era``) is nearly all multiplexers, which
select and shift its 384-bit erasure vectors.

Demapper
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Cells
     - Flip-flops
     - Adders and multipliers
     - Multiplexers
     - Other
     - Macros
   * - ``pkd_dmap_lane``
     - 1
     - 72,269
     - 4,034
     - 48,137
     - 19,843
     - 255
     - 0
   * - ``pkd_dmap_build``
     - 1
     - 9,063
     - 2,313
     - 1,320
     - 5,198
     - 232
     - 0
   * - ``pkd_dmap_nvar``
     - 1
     - 6,718
     - 454
     - 3,759
     - 2,249
     - 256
     - 0
   * - ``pkd_dmap_pack``
     - 1
     - 6,713
     - 1,198
     - 167
     - 5,214
     - 134
     - 0
   * - ``pkd_dmap``
     - 1
     - 4,809
     - 852
     - 24
     - 3,899
     - 34
     - 0
   * - Other modules
     - 
     - 1,901
     - 821
     - 107
     - 971
     - 2
     - 0
   * - Total
     - 
     - 101,473
     - 9,672
     - 53,514
     - 37,374
     - 913
     - 0

The lane forms the squared distance to all 32 points in every clock (64 squarers and 32 sums) and keeps ten
minimum trees over them, one for each bit value of five bits. The small build needs fewer than 0.5 symbols per
clock, so its lane could take half the points per clock over two clocks.

Post-processing
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Cells
     - Flip-flops
     - Adders and multipliers
     - Multiplexers
     - Other
     - Macros
   * - ``pkd_pp_rq``
     - 8
     - 46,597
     - 1,616
     - 27,789
     - 16,480
     - 712
     - 0
   * - ``pkd_ram_1r1w`` in ``pkd_pp_obuf``
     - 4
     - 19,079
     - 4,160
     - 0
     - 14,531
     - 388
     - 0
   * - ``pkd_pp``
     - 1
     - 3,581
     - 2,827
     - 24
     - 697
     - 33
     - 0
   * - Other modules
     - 
     - 1,061
     - 270
     - 65
     - 676
     - 49
     - 1
   * - Total
     - 
     - 70,318
     - 8,873
     - 27,878
     - 32,384
     - 1,182
     - 1

The eight requantizers (``pkd_pp_rq``) each carry a 33 x 16-bit scale product and their own 64-entry activation
table select. The output buffer is four 16 x 64 banks of 1,024 bits in flip-flops with their read multiplexers.

Engine
~~~~~~

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Cells
     - Flip-flops
     - Adders and multipliers
     - Multiplexers
     - Other
     - Macros
   * - ``pkd_mxe_pe``
     - 1
     - 2,208
     - 179
     - 1,667
     - 359
     - 3
     - 0
   * - Total
     - 
     - 2,208
     - 179
     - 1,667
     - 359
     - 3
     - 0

A PE alone is 2,208 cells here, with 179 flip-flops (three 17-bit products, two 32-bit accumulators and two
32-bit shadows) and three 8 x 9 signed multipliers in the adder column. The flow's speed mapping gives about 40 %
more, which is the 3,006 cells per PE of the 8 x 2 array with its control. The weight pre-additions and the
activation sum are formed once per row and column, and the column broadcast registers are shared by the PEs of a
column, so no pipeline is duplicated per PE.
