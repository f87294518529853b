Synthesis
=========

Every unit is synthesized on its own by the synthesis step of the stock OpenROAD flow on ASAP7 and then timed
with OpenSTA at the slow corner. You run both with ``make synth``. Each unit has a configuration
``syn/<unit>/config.mk`` that names its top module and includes the shared settings in ``syn/common.mk``. All units
share the constraint file ``syn/constraint.sdc`` and the timing script ``syn/timing.tcl``.

Running
-------

``make synth`` runs the flow and the timing once per unit and build, then prints one table of cells, area, slack and
worst path. The target fails when a flow or timing run fails, a report is missing or has a line it cannot read, a
unit reaches 40,000 cells, or a unit has negative setup slack. These variables select the runs:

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
``reports/asap7/pkd_fe/base/synth_stat.txt``, the library list ``libs.log``, and the timing log ``sta.log`` with its
exit code ``sta.rc`` and its figures ``timing.txt``. The table is also written to ``build/synth/summary.txt``. A
single run is ``make synth-fe-small``, and the engine at the full small array is
``make synth-mxe-small PKD_TOP_PARAMS="ROWS 32 COLS 4" BUILD_DIR=build/mxe_full``. A run takes from 2 to 15
minutes, most of it in ABC, so start ``make synth -j 2`` in the background and keep other builds small while it runs.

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
     - 625 ps (20 % of the period) on every input except ``clk`` and on every output
   * - Timing exceptions
     - ``rst_n`` is a false path in ``syn/timing.tcl`` only, for the reason given above. The SDC has none.

The engine is synthesized at a reduced array of 8 rows by 2 columns (``ROWS`` = 8, ``COLS`` = 2), because a
PE is about 3,000 cells in the flow and the small build's 32 x 4 array is then near 400,000 cells. Every
other unit is synthesized at its build size.

Memory macros
-------------

Every RAM of the design sits behind ``pkd_ram_1p`` or ``pkd_ram_1r1w``. In simulation and in ``make elab``
both wrappers are a behavioural array. Only the synthesis configuration defines ``PKD_SYNTH_MACROS``, and then
a wrapper whose array holds more than 4,096 bits instantiates ``pkd_ram_1p_macro`` or ``pkd_ram_1r1w_macro``
instead, which tile ASAP7 macros. Arrays of 4,096 bits or fewer stay flip-flops. The flow refuses a memory
above 4,096 bits that is not a macro.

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
     - 4 of 64 x 64, 4,096, flip-flops
     - 4 of 64 x 256, 16,384, 2 ``fakeregfile_128x64`` (2 rows)
   * - seq
     - ``u_tag.u_rec``
     - 1R1W
     - 103 x 256, 26,368, 4 ``fakeregfile_128x64`` (2 rows, 2 columns)
     - 103 x 1024, 105,472, 16 ``fakeregfile_128x64`` (8 rows, 2 columns)

The sequencer's window store in the small build holds exactly 4,096 bits per bank, so it stays flip-flops.
The filter's W256 twiddle table is a constant table of 33 cosine and sine pairs per path (``u_twid``), which
synthesis keeps in logic.

Results
-------

The tables give every unit after synthesis and slow-corner timing, as measured by ``make synth`` with
``BUILD_DIR`` set to a folder of its own. The cell count includes flip-flops and macros, and the area includes the
macros. The slack is the setup slack before placement, with an ideal clock and no wire load, so it is an upper
bound for the slack after layout. The engine (``mxe``) is at 8 x 2 in both tables.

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
   * - fe
     - 39,692
     - 5,145
     - 909
     - 0
     - 36
     - ``reg_fe_cfg[129]``, ``u_loop.fe_dc_i_state[28]$_DFFE_PN0P_/D``
     - none
   * - dec
     - 26,904
     - 4,127
     - 1,760
     - 0
     - 18
     - ``fe_smp_i[0]``, ``g_stage[0].u_hb.g_out[0].g_part[0].pair0_s1[15]$_DFF_P_/D``
     - none
   * - mf
     - 109,943
     - 18,943
     - 1,503
     - 0
     - 33
     - ``u_ifft.u_t6.g_path[0].u_ccm.g_w32.mf_xb_hi_s2[0]$_SDFF_PN0_/Q``, ``u_ifft.u_t6.g_path[0].u_ccm.mf_y_s3[33]$_DFF_P_/D``
     - 8 ``fakeregfile_128x64``, 4 ``fakeregfile_32x46``, 2 ``fakeregfile_64x64``
   * - str
     - 34,762
     - 4,900
     - 1,642
     - 0
     - 29
     - ``str_step_nom_r[0]$_DFF_P_/Q``, ``u_loop.str_step_g7[13]$_DFF_PN0_/D``
     - none
   * - dmap
     - 95,455
     - 12,516
     - 1,360
     - 0
     - 13
     - ``pp_eq_desc[1]``, ``dmap_eq_ready``
     - none
   * - regs
     - 28,284
     - 4,159
     - 1,289
     - 0
     - 22
     - ``cnt_evt[6]``, ``u_cnt.cnt_value[780]$_DFF_PN0_/D``
     - none
   * - spad
     - 73,000
     - 22,441
     - 1,460
     - 0
     - 17
     - ``pp_eq_valid``, ``u_cap.spad_cap_seq[31]$_DFFE_PN0P_/D``
     - 2 ``fakeram7_128x64``, 4 ``fakeram7_256x256``
   * - mxe
     - 48,096
     - 6,101
     - 1,693
     - 0
     - 18
     - ``u_ctl.mxe_job_s0[5]$_DFFE_PN0P_/QN``, ``mxe_job_ready``
     - none
   * - pp
     - 77,113
     - 9,992
     - 1,188
     - 0
     - 28
     - ``mxe_drn_acc_i[0]``, ``g_lane[0].u_rq_i.pp_sum_s4[30]$_DFF_P_/D``
     - 1 ``fakeregfile_128x64``
   * - fsc
     - 131,638
     - 18,224
     - 978
     - 0
     - 45
     - ``fsc_cnt_s0$_DFF_PN0_/QN``, ``fsc_phase_reg[31]$_DFF_PN0_/D``
     - none
   * - seq
     - 149,576
     - 21,034
     - 1,005
     - 0
     - 29
     - ``reg_fsc_cfg[160]``, ``u_in.seq_data_run[15]$_DFF_PN0_/D``
     - 4 ``fakeregfile_128x64``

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
   * - fe
     - 101,952
     - 12,959
     - 586
     - 0
     - 44
     - ``reg_fe_cfg[55]``, ``u_loop.fe_imp_thr[34]$_DFF_PN1_/D``
     - none
   * - dec
     - 30,571
     - 4,697
     - 1,755
     - 0
     - 18
     - ``fe_smp_i[17]``, ``g_stage[0].u_hb.g_out[1].g_part[0].pair2_s1[15]$_DFF_P_/D``
     - none
   * - mf
     - 504,180
     - 71,068
     - 1,290
     - 0
     - 37
     - ``u_ifft.u_t3.g_path[3].u_cmul.mf_k1_s2[0]$_DFF_P_/Q``, ``u_ifft.u_t3.g_path[3].u_cmul.mf_re_out[10]$_SDFF_PN1_/D``
     - 18 ``fakeregfile_32x46``
   * - str
     - 107,272
     - 14,786
     - 1,332
     - 0
     - 35
     - ``str_step_nom_r[3]$_DFF_P_/Q``, ``u_loop.str_mon_dev_m1[33]$_DFF_P_/D``
     - none
   * - dmap
     - not measured
     -
     -
     -
     -
     -
     -
   * - regs
     - 28,472
     - 4,179
     - 1,353
     - 0
     - 22
     - ``cnt_evt[39]``, ``u_cnt.cnt_value[421]$_DFF_PN0_/D``
     - none
   * - spad
     - 101,611
     - 26,248
     - 1,351
     - 0
     - 11
     - ``reg_seq_k1[0]``, ``spad_eq_ready``
     - 2 ``fakeram7_128x64``, 4 ``fakeram7_256x256``
   * - mxe
     - 48,096
     - 6,101
     - 1,693
     - 0
     - 18
     - ``u_ctl.mxe_job_s0[5]$_DFFE_PN0P_/QN``, ``mxe_job_ready``
     - none
   * - pp
     - 300,528
     - 38,082
     - 921
     - 0
     - 34
     - ``mxe_drn_acc_q[0]``, ``g_lane[0].u_rq_q.pp_sum_s4[31]$_DFF_P_/D``
     - 4 ``fakeregfile_128x64``
   * - fsc
     - not measured
     -
     -
     -
     -
     -
     -
   * - seq
     - not measured
     -
     -
     -
     -
     -
     -

Every unit that was run meets the 3,125 ps clock before placement, so no path needed a fix and no timing
exception was added. The smallest slack is that of ``fe``, 909 ps in the small build and 586 ps in the large
build, on paths of 36 and 44 cells from a configuration input into the loop state. Depth counts cells, and a ripple adder bit is two of them, which
is why paths of 30 to 45 cells still fit. Layout adds wire and clock-tree delay that these figures leave out.

Units marked not measured have not been synthesized in that build. These units of the small build are over
the 40,000-cell limit:

- ``mf`` is 109,943 cells (145,895 before the changes described below). Arithmetic is what remains.
  In the large build it is 504,180 cells with 66,261 flip-flops. Its overlap ring and coefficient store
  are 16 banks of 2,048 or 2,112 bits, each under 4,096 bits and so built from flip-flops, and the W32 twiddle,
  W256 twiddle and coefficient product are repeated on eight paths.
- ``seq`` is 149,576 cells. Its four window store banks hold exactly 4,096 bits each in the small build, so
  the RAM wrapper keeps them as 16,384 flip-flops with their read multiplexers. A wrapper threshold that
  maps arrays of 4,096 bits and more to macros would turn them into register files.
- ``fsc`` is 131,638 cells, ``dmap`` 95,455, ``pp`` 77,113 at its 32 x 4 array and ``spad`` 73,000.
- ``mxe`` is 48,096 cells at 8 x 2, about 3,000 cells per PE, so the reduced layout size must be smaller
  (for example 4 x 2) to stay under the limit.

At the small build's full array (``make synth-mxe-small PKD_TOP_PARAMS="ROWS 32 COLS 4"``) the engine is
343,579 cells and 43,464 um² with 24,763 flip-flops, which is 2,684 cells per PE with the control and the
broadcast registers. It meets the clock with 1,723 ps of slack on a 16-cell path from the job controller to
``mxe_job_ready``. Its synthesis took 26 minutes and 1.6 GB of memory. The large build's 32 x 16 array has not
been synthesized. The whole small top, about 1.1 million cells by the sum of the units above, has not been
synthesized either.

Where the cells go
------------------

Filter
~~~~~~

The filter was synthesized once more by hand with the flow's ``SYNTH_HIERARCHICAL = 1`` in the small build,
before the changes listed below, to see the share of each block. That run is not a make target. Hierarchical synthesis cannot propagate the constant path
index into the twiddle stages, so its total (194,082 cells, 30,442 um²) is above the flat result of
145,895 cells and 25,016 um². Flip-flops were 28,661 of the flat cells and 42 % of the flat area.

.. list-table::
   :header-rows: 1

   * - Block (small build, both transforms)
     - Instances
     - Cells
     - Area (um²)
   * - W32 constant twiddles (``u_t6``), all nine constant products of both parts, then a select
     - 4
     - 48,302
     - 5,566
   * - Feedback lines and butterflies, stages 1 to 8
     - 14 stages
     - 40,453
     - 8,754
   * - Three-multiply products of 17 x 17 bits (W256 twiddle and coefficient)
     - 6
     - 39,042
     - 4,870
   * - W8 constant twiddles (``u_t2``, ``u_t5``)
     - 8
     - 27,328
     - 3,794
   * - Output buffer, two 2,112-bit flip-flop arrays with their read multiplexers
     - 1
     - 22,599
     - 3,189
   * - W256 twiddle tables of 256 entries
     - 4
     - 5,856
     - 578
   * - Overlap ring control and its two macros
     - 1
     - 5,755
     - 1,785
   * - Block records, tag delay, status, W4 turns and coefficient store
     - 
     - 4,747
     - 1,907

The stage 1 lines alone are 8,192 flip-flops (11,324 cells, 3,346 um²). The stage 2 lines of both transforms
are another 4,096 bits, exactly the wrapper's flip-flop limit, so sharing them would not give a macro. Each W8 twiddle carried the full W32 datapath (eight selected 33-bit partial products in registers)
for one non-trivial constant. These design choices were changed, with unchanged results and latency:

- The stage 1 lines of both transforms share one ``pkd_ram_1r1w`` (``u_line``), which maps to macros.
- The output buffer keeps both words of a burst in one row of one ``pkd_ram_1r1w`` (``u_out.u_pair``), which
  maps to macros and drops the two 64-deep read multiplexers.
- A W8 twiddle pre-adds a + b and b - a and multiplies by 11585 alone.
- The W256 table holds 33 angles instead of 256 and folds the rest by symmetry.

Each change was compared with the old RTL. The W8 and W32 twiddle and the W256 stage gave the same outputs
for 200,000 and 100,000 random words with full-scale corner values in an Icarus run, and the filter tests
``mf_sqnr``, ``mf_stream``, ``mf_model`` and ``mf_model_corner`` pass. The changed filter is in the tables above, with
15,405 flip-flops instead of 28,661.

What remains is arithmetic. The W32 twiddle forms all nine constant products of both parts before it selects
four, and each 17 x 17 three-multiply product is about 6,500 cells. A shared-subexpression W32 multiplier and
tabulated pre-additions of the W256 constants are the next steps. The filter will stay above 40,000 cells
in the small build with both, so layout must take it at reduced size or by its transforms.

Engine
~~~~~~

A PE synthesized alone by hand (Yosys ``synth`` and ``abc`` on the ASAP7 slow-corner cells, not a make target)
is 1,984 cells and 273 um² (2,101 cells before the accumulator change below). The flow's speed mapping gives
about 40 % more, which is the 3,006 cells per PE of the 8 x 2 array with its control (3,109 before the change)
and 2,684 at 32 x 4.

.. list-table::
   :header-rows: 1

   * - Part of one PE
     - Cells
     - Area (um²)
   * - Three 8 x 9 signed multipliers
     - 1,143
     - 132
   * - 179 flip-flops (three 17-bit products, two 32-bit accumulators, two 32-bit shadows)
     - 179
     - 65
   * - Two 18-bit term adders, two 32-bit accumulator adders with the first-step clear, shadow load and
       shift multiplexers
     - 662
     - 75

The planned 1,000 cells cannot hold three multipliers and 179 flip-flops on ASAP7. The 32-bit accumulators and
shadows are kept. The accumulator load enable was replaced by forcing the terms to zero outside a step,
which saves 64 multiplexers for 36 AND gates per PE (6 % of its cells). The weight pre-additions and the
activation sum are already formed once per row and column, and the column broadcast registers are shared by
16 PEs, so no pipeline is duplicated per PE.
