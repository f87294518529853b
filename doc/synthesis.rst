Synthesis
=========

Every unit is synthesized on its own by the synthesis step of the stock OpenROAD flow on ASAP7 and then timed
with OpenSTA at the slow corner. You run both with ``make synth``. Each unit has a configuration
``syn/<unit>/config.mk`` that names its top module and includes the shared settings in ``syn/common.mk``. All units
share the constraint files ``syn/constraint.sdc`` and ``syn/boundary.sdc`` and the timing script ``syn/timing.tcl``.

Running
-------

``make synth`` runs the flow and the timing once per unit and build, then prints one table of cells, area, slack and
worst path. The target fails when a flow or timing run fails, a report is missing or has a line it cannot read, a
unit reaches 40,000 cells, or a unit has negative setup slack against either SDC file (see Timing below). These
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

Each netlist is timed twice. The first run uses ``syn/constraint.sdc``, whose port delays of 20 % of the period
leave most of the clock to the logic inside the unit. The second run uses ``syn/boundary.sdc``, which sets the input
and the output delays to half the period (1,562.5 ps) each. A path from a register of one unit through its output
logic into the first register stage of the next unit then meets the period whenever both units meet their
boundary figure, because the two halves add up to exactly one clock. A unit with a negative boundary slack must
register the port of its worst boundary path, or the whole top can miss the clock even though every unit meets it
alone.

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
     - 625 ps (20 % of the period) on every input except ``clk`` and on every output, and 1,562.5 ps in the
       boundary run
   * - Timing exceptions
     - ``rst_n`` is a false path in ``syn/timing.tcl`` only, for the reason given above. The SDC has none.

The engine is synthesized at a reduced array of 8 rows by 2 columns (``ROWS`` = 8, ``COLS`` = 2), because a
PE is about 3,000 cells in the flow and the small build's 32 x 4 array is then near 400,000 cells. Every
other unit is synthesized at its build size.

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
``syn/boundary.sdc``. The engine (``mxe``) is at 8 x 2 in both tables.

Rows whose boundary column reads not rerun were not synthesized again for these tables. They keep the figures of an
earlier ``make synth`` run, which can predate the latest RTL of the unit (the small build's ``spad`` was listed at
73,000 cells that way and measures 101,130 now), so treat them as estimates.

The tables were measured on the RTL before its latest area changes. Those changes were measured afterwards
with ``make synth-<unit>-small`` in the small build only: ``seq`` fell to 67,642 cells (WNS 1,056 ps,
boundary WNS 118 ps), because its store banks now sit in two 128 x 64 RAMs, ``fsc`` to 130,228 cells (WNS
1,121 ps, boundary WNS 746 ps) and ``dmap`` to 88,201 cells (WNS 1,312 ps). The wrappers now map arrays of
exactly 4,096 bits to macros as well, which the ``mf``, ``pp`` and ``spad`` figures below do not include
yet, and ``mf``, ``pp``, ``spad`` and the large build were not synthesized again after these changes.

Small build (``LANES`` = 1):

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um²)
     - WNS (ps)
     - TNS (ps)
     - Depth
     - Worst path (start, end)
     - Macros
     - Boundary WNS (ps)
   * - fe
     - 42,618
     - 5,514
     - 831
     - 0
     - 34
     - ``reg_fe_cfg[52]``, ``u_loop.fe_imp_thr[35]$_DFF_PN1_/D``
     - none
     - -106
   * - dec
     - 26,904
     - 4,127
     - 1,760
     - 0
     - 18
     - ``fe_smp_i[0]``, ``g_stage[0].u_hb.g_out[0].g_part[0].pair0_s1[15]$_DFF_P_/D``
     - none
     - 823
   * - mf
     - 109,943
     - 18,943
     - 1,503
     - 0
     - 33
     - ``u_ifft.u_t6.g_path[0].u_ccm.g_w32.mf_xb_hi_s2[0]$_SDFF_PN0_/Q``, ``u_ifft.u_t6.g_path[0].u_ccm.mf_y_s3[33]$_DFF_P_/D``
     - 8 ``fakeregfile_128x64``, 4 ``fakeregfile_32x46``, 2 ``fakeregfile_64x64``
     - not rerun
   * - str
     - 34,762
     - 4,900
     - 1,642
     - 0
     - 29
     - ``str_step_nom_r[0]$_DFF_P_/Q``, ``u_loop.str_step_g7[13]$_DFF_PN0_/D``
     - none
     - not rerun
   * - dmap
     - 94,262
     - 12,368
     - 1,257
     - 0
     - 28
     - ``reg_dmap_cfg_p1[164]``, ``u_nvar.dmap_quot_d2[2][23]$_DFF_P_/D``
     - none
     - -383
   * - regs
     - 28,361
     - 4,175
     - 1,341
     - 0
     - 22
     - ``cnt_evt[21]``, ``u_cnt.cnt_value[609]$_DFF_PN0_/D``
     - none
     - 404
   * - spad
     - 101,130
     - 26,203
     - 1,312
     - 0
     - 23
     - ``reg_spad_cfg[65]``, ``u_cap.spad_cap_seq[24]$_DFFE_PN0P_/D``
     - 2 ``fakeram7_128x64``, 4 ``fakeram7_256x256``
     - -542
   * - mxe
     - 48,096
     - 6,101
     - 1,693
     - 0
     - 18
     - ``u_ctl.mxe_job_s0[5]$_DFFE_PN0P_/QN``, ``mxe_job_ready``
     - none
     - 756
   * - pp
     - 77,113
     - 9,992
     - 1,188
     - 0
     - 28
     - ``mxe_drn_acc_i[0]``, ``g_lane[0].u_rq_i.pp_sum_s4[30]$_DFF_P_/D``
     - 1 ``fakeregfile_128x64``
     - -116
   * - fsc
     - 133,094
     - 18,401
     - 1,059
     - 0
     - 41
     - ``u_car.fsc_car_err_u1[0]$_DFF_P_/Q``, ``u_car.fsc_car_quiet[0]$_DFFE_PN1P_/D``
     - none
     - 719
   * - seq
     - 159,758
     - 22,845
     - 970
     - 0
     - 32
     - ``reg_fsc_cfg[131]``, ``u_in.seq_pilot_run[6]$_DFF_PN0_/D``
     - 4 ``fakeregfile_128x64``
     - 32

Large build (``LANES`` = 4):

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um²)
     - WNS (ps)
     - TNS (ps)
     - Depth
     - Worst path (start, end)
     - Macros
     - Boundary WNS (ps)
   * - fe
     - 101,952
     - 12,959
     - 586
     - 0
     - 44
     - ``reg_fe_cfg[55]``, ``u_loop.fe_imp_thr[34]$_DFF_PN1_/D``
     - none
     - not rerun
   * - dec
     - 30,571
     - 4,697
     - 1,755
     - 0
     - 18
     - ``fe_smp_i[17]``, ``g_stage[0].u_hb.g_out[1].g_part[0].pair2_s1[15]$_DFF_P_/D``
     - none
     - not rerun
   * - mf
     - 504,180
     - 71,068
     - 1,290
     - 0
     - 37
     - ``u_ifft.u_t3.g_path[3].u_cmul.mf_k1_s2[0]$_DFF_P_/Q``, ``u_ifft.u_t3.g_path[3].u_cmul.mf_re_out[10]$_SDFF_PN1_/D``
     - 18 ``fakeregfile_32x46``
     - not rerun
   * - str
     - 107,272
     - 14,786
     - 1,332
     - 0
     - 35
     - ``str_step_nom_r[3]$_DFF_P_/Q``, ``u_loop.str_mon_dev_m1[33]$_DFF_P_/D``
     - none
     - not rerun
   * - dmap
     - 303,780
     - 38,969
     - 1,320
     - 0
     - 26
     - ``reg_dmap_cfg_p1[163]``, ``u_nvar.dmap_quot_d2[3][22]$_DFF_P_/D``
     - none
     - -434
   * - regs
     - 28,472
     - 4,179
     - 1,353
     - 0
     - 22
     - ``cnt_evt[39]``, ``u_cnt.cnt_value[421]$_DFF_PN0_/D``
     - none
     - not rerun
   * - spad
     - 101,611
     - 26,248
     - 1,351
     - 0
     - 11
     - ``reg_seq_k1[0]``, ``spad_eq_ready``
     - 2 ``fakeram7_128x64``, 4 ``fakeram7_256x256``
     - not rerun
   * - mxe
     - 48,096
     - 6,101
     - 1,693
     - 0
     - 18
     - ``u_ctl.mxe_job_s0[5]$_DFFE_PN0P_/QN``, ``mxe_job_ready``
     - none
     - not rerun
   * - pp
     - 300,528
     - 38,082
     - 921
     - 0
     - 34
     - ``mxe_drn_acc_q[0]``, ``g_lane[0].u_rq_q.pp_sum_s4[31]$_DFF_P_/D``
     - 4 ``fakeregfile_128x64``
     - not rerun
   * - fsc
     - 218,196
     - 30,132
     - 521
     - 0
     - 53
     - ``fsc_pos_reg[6]$_DFF_PN0_/QN``, ``fsc_phase_reg[31]$_DFF_PN0_/D``
     - none
     - 123
   * - seq
     - 89,862
     - 20,529
     - 196
     - 0
     - 40
     - ``u_tag.seq_rec_wr[1]$_DFFE_PN0P_/QN``, ``u_in.seq_data_run[9]$_DFF_PN0_/D``
     - 32 ``fakeregfile_128x64``
     - -623

Worst boundary paths:

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Boundary WNS (ps)
     - Depth
     - Worst boundary path (start, end)
   * - fe
     - small
     - -106
     - 34
     - ``reg_fe_cfg[52]``, ``u_loop.fe_imp_thr[35]$_DFF_PN1_/D``
   * - dec
     - small
     - 823
     - 18
     - ``fe_smp_i[0]``, ``g_stage[0].u_hb.g_out[0].g_part[0].pair0_s1[15]$_DFF_P_/D``
   * - dmap
     - small
     - -383
     - 9
     - ``pp_eq_desc[1]``, ``dmap_eq_ready``
   * - regs
     - small
     - 404
     - 22
     - ``cnt_evt[21]``, ``u_cnt.cnt_value[609]$_DFF_PN0_/D``
   * - spad
     - small
     - -542
     - 13
     - ``reg_spad_cfg[65]``, ``spad_eq_ready``
   * - mxe
     - small
     - 756
     - 18
     - ``u_ctl.mxe_job_s0[5]$_DFFE_PN0P_/QN``, ``mxe_job_ready``
   * - pp
     - small
     - -116
     - 3
     - ``mxe_drn_valid``, ``pp_idle``
   * - fsc
     - small
     - 719
     - 16
     - ``fsc_pos_reg[2]$_DFF_PN0_/QN``, ``fsc_frame_safe``
   * - seq
     - small
     - 32
     - 32
     - ``reg_fsc_cfg[131]``, ``u_in.seq_pilot_run[6]$_DFF_PN0_/D``
   * - dmap
     - large
     - -434
     - 12
     - ``pp_eq_desc[1]``, ``dmap_eq_ready``
   * - fsc
     - large
     - 123
     - 29
     - ``fsc_frame_len_r[3]$_DFF_P_/Q``, ``fsc_frame_safe``
   * - seq
     - large
     - -623
     - 45
     - ``reg_fsc_cfg[130]``, ``u_in.seq_data_run[9]$_DFF_PN0_/D``

Every unit that was run meets the 3,125 ps clock before placement against ``syn/constraint.sdc``, so no path
needed a fix and no timing exception was added. The smallest slack of the units run for these tables is that of
``seq`` in the large build, 196 ps on a 40-cell path from the record tags into the input run counter, and ``fsc``
in the large build has the deepest path, 53 cells from the position counter into the phase accumulator with
521 ps to spare. Depth counts cells, and a ripple adder bit is two of them, which is why paths of 30 to 50 cells
still fit. Layout adds wire and clock-tree delay that these figures leave out.

These units fail the boundary budget and must register the named port before the whole top can meet the clock:

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Slack (ps)
     - Path
     - Cause
   * - ``dmap``
     - small and large
     - -383 and -434
     - ``pp_eq_desc`` to ``dmap_eq_ready``, 9 and 12 cells
     - ``dmap_eq_ready`` looks up the pending bit of the incoming descriptor in the descriptor table, so ready
       depends on the data and the valid of the same clock
   * - ``spad``
     - small
     - -542
     - ``reg_spad_cfg`` to ``spad_eq_ready``, 13 cells
     - ``spad_eq_ready`` is the capture ring's room test on the configuration, or ``dmap_eq_ready`` passed through
   * - ``pp``
     - small
     - -117
     - ``mxe_drn_valid`` to ``pp_idle``, 3 cells
     - ``pp_idle`` is formed from the input valid, and any input-to-output path has no budget left
   * - ``fe``
     - small
     - -106
     - ``reg_fe_cfg`` to ``u_loop.fe_imp_thr``, 34 cells
     - the impulse threshold is the product of the configured multiplier and the AGC power, formed in one clock
   * - ``seq``
     - large
     - -623
     - ``reg_fsc_cfg`` to ``u_in.seq_data_run``, 45 cells
     - the input stage derives its run length from frame configuration in the same clock as it uses it

Note that these ready paths chain at the top. ``pp_eq_desc`` and ``pp_eq_valid`` reach ``dmap_eq_ready``, which
``spad`` passes on as ``spad_eq_ready`` to the output buffer of ``pp``, so the whole path crosses three units in one
clock. The configuration inputs (``reg_*``) are register outputs of ``regs``, so their half-period budget is
pessimistic, but the 45-cell path of ``seq`` keeps only 314 ps against the unit SDC too.

These units are over the 40,000-cell limit:

- Small build: ``seq`` 159,758, ``fsc`` 133,094, ``spad`` 101,130, ``dmap`` 94,262, ``pp`` 77,113, ``mxe``
  48,096 at the reduced 8 x 2 array and ``fe`` 42,618, and from the earlier run ``mf`` 109,943.
- Large build: ``dmap`` 303,780, ``fsc`` 218,196 and ``seq`` 89,862, and from the earlier run ``mf`` 504,180,
  ``pp`` 300,528, ``str`` 107,272, ``fe`` 101,952, ``spad`` 101,611 and ``mxe`` 48,096.

The largest avoidable shares are listed with the breakdowns below. The large build's ``seq`` is smaller than the
small build's because its window store banks are 16,384 bits and map to register files.

Engine at the full small array
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth-mxe-small PKD_TOP_PARAMS="ROWS 32 COLS 4" BUILD_DIR=build/mxe_full`` synthesizes the engine at the
small build's full array, so that the broadcast and drain fan-out are those of the product. It is 343,579 cells and
43,464 um² with 24,763 flip-flops, which is 2,684 cells per PE with the control and the broadcast registers. It
meets the clock with 1,723 ps of slack on a 16-cell path from the job controller (``u_ctl.mxe_job_s0[4]``) to
``mxe_job_ready``, and its boundary slack is 786 ps on the same path. Its synthesis took 40 minutes and 1.6 GB of
memory on a loaded machine. The large build's 32 x 16 array has not been synthesized. The whole small top, about 1.1
million cells by the sum of the units above, has not been synthesized either.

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
   * - ``pkd_mf_ccm``
     - 12
     - 36,008
     - 3,636
     - 15,684
     - 16,376
     - 312
     - 0
   * - ``pkd_mf_cmul3``
     - 6
     - 35,940
     - 1,380
     - 33,852
     - 576
     - 132
     - 0
   * - ``pkd_mf_sdf``
     - 28
     - 25,044
     - 8,960
     - 12,166
     - 2,940
     - 978
     - 0
   * - ``pkd_mf_csd``
     - 72
     - 20,158
     - 0
     - 20,158
     - 0
     - 0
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
     - 9,477
     - 1,948
     - 2,107
     - 4,992
     - 416
     - 14
   * - Total
     - 
     - 132,275
     - 16,334
     - 84,123
     - 29,168
     - 2,636
     - 14

The filter's cells are mostly arithmetic. The W32 twiddles (``pkd_mf_ccm``) form all nine constant products of both
parts before they select the four that the exponent needs, so their multiplexers are as large as their adders. The
feedback lines of stages 2 to 8 (``pkd_mf_sdf``) stay flip-flops because each line is under the wrapper's 4,096-bit
limit, and they hold most of the unit's flip-flops. The three-multiply products of 17 x 17 bits (``pkd_mf_cmul3``)
for the W256 twiddle and the coefficient are about 6,000 cells each.

The shared stage 1 line (``u_line``), the paired output buffer (``u_out.u_pair``), the pre-added W8 twiddle and the
folded 33-angle W256 table replaced earlier forms of the same blocks. Each was compared with the earlier RTL on
200,000 and 100,000 random words with full-scale corner values in an Icarus run, which is not a make target, and the
filter tests ``mf_sqnr``, ``mf_stream``, ``mf_model`` and ``mf_model_corner`` pass.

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

The unique-word correlator (``pkd_fsc_corr``) is the largest block. Its 128-entry history keeps 12-bit differential
products and energies, and most of its cells are the multiplexers that align the history with the programmable
word length. Three full adder trees over the history (``pkd_fsc_tree``) follow it, one of them for the energy,
which is a sliding sum and could be kept by one adder and one subtractor.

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

Half of the sequencer is its window store. The four banks of 64 x 64 bits (``g_bank[*].u_store``) hold exactly
4,096 bits each, so the wrapper keeps them as 16,384 flip-flops with their read multiplexers, although
``fakeregfile_64x64`` has exactly this shape. The erasure stage (``pkd_seq_era``) is nearly all multiplexers, which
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
