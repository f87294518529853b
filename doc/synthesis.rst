Synthesis
=========

Every unit is synthesized on its own by the synthesis step of the stock OpenROAD flow on ASAP7, and the
result is checked against the layout limit of 40,000 cells per unit. You run it with ``make synth``. Each unit
has a configuration ``syn/<unit>/config.mk`` that names its top module and includes the shared settings in
``syn/common.mk``. All units share the constraint file ``syn/constraint.sdc``.

Running
-------

``make synth`` runs the flow once per unit and build, then prints a table of cell counts and macros. The
target fails when a run fails or a unit reaches 40,000 cells. These variables select the runs:

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``PKD_SYNTH_UNITS``
     - ``fe dec mf str dmap regs spad mxe pp fsc seq``
     - units to synthesize, each with its top module ``pkd_<unit>``
   * - ``PKD_SYNTH_BUILDS``
     - ``small``
     - ``small`` (``LANES`` = 1), ``large`` (``LANES`` = 4) or both
   * - ``PKD_SYNTH_LIMIT``
     - 40000
     - cell limit per unit
   * - ``FLOW_HOME``
     - ``/opt/orfs/flow``
     - OpenROAD flow installation

A run of unit ``fe`` in the small build keeps everything in ``build/synth/fe_small/``: the flow log
``flow.log``, its exit code ``flow.rc``, the netlist under ``results/`` and the Yosys statistics in
``reports/asap7/pkd_fe/base/synth_stat.txt``. The table is also written to ``build/synth/summary.txt``. A
single run is ``make synth-fe-small``. Each run takes a few minutes, up to about 10 for the largest units,
most of it in ABC, so start ``make synth`` in the background and keep other builds small while it runs.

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

The engine is synthesized at a reduced array of 8 rows by 2 columns (``ROWS`` = 8, ``COLS`` = 2), because a
PE is about 1,000 cells and even the small array is over 100,000 cells. Every other unit is synthesized at
its build size.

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
covers eight one-port shapes and nine 1R1W shapes, among them every shape of the design that maps to macros,
a non-power-of-two depth, row tiling of every kind and about 400 same-address collisions per 1R1W shape.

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
     - ``u_out.u_even``, ``u_out.u_odd``
     - 1R1W
     - 33 x 64, 2,112, flip-flops
     - 132 x 16, 2,112, flip-flops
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
The filter's twiddle tables (``u_fft.u_t3`` and ``u_ifft.u_t3``, 32 x 256 = 8,192 bits per path) are constant
tables outside the wrappers, and the flow treats them as memories too (see the results).

Results
-------

The table gives the cell count of each unit after synthesis in the small build (``LANES`` = 1), as measured
by ``make synth``. The count includes flip-flops and macros.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Cells
     - Macros
     - Under 40,000
   * - fe
     - ``LANES`` = 1
     - 40,203
     - none
     - no
   * - dec
     - ``LANES`` = 1
     - 26,904
     - none
     - yes
   * - mf
     - ``LANES`` = 1
     - 145,895
     - 8 ``fakeregfile_128x64``
     - no
   * - str
     - ``LANES`` = 1
     - 34,884
     - none
     - yes
   * - dmap
     - ``LANES`` = 1
     - 97,426
     - none
     - no
   * - regs
     - ``LANES`` = 1
     - 26,490
     - none
     - yes
   * - spad
     - ``LANES`` = 1
     - 38,355
     - 4 ``fakeram7_256x256``, 2 ``fakeram7_128x64``
     - yes
   * - mxe
     - ``LANES`` = 1, ``ROWS`` = 8, ``COLS`` = 2
     - 49,750
     - none
     - no
   * - pp
     - ``LANES`` = 1
     - 76,560
     - 1 ``fakeregfile_128x64``
     - no
   * - fsc
     - ``LANES`` = 1
     - 121,593
     - none
     - no
   * - seq
     - ``LANES`` = 1
     - 131,862
     - 4 ``fakeregfile_128x64``
     - no

In the large build (``LANES`` = 4, ``make synth PKD_SYNTH_BUILDS=large``) these units have been run so far:

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Cells
     - Macros
     - Under 40,000
   * - dec
     - ``LANES`` = 4
     - 30,571
     - none
     - yes
   * - spad
     - ``LANES`` = 4
     - 38,355
     - 4 ``fakeram7_256x256``, 2 ``fakeram7_128x64``
     - yes
   * - seq
     - ``LANES`` = 4
     - 57,874
     - 24 ``fakeregfile_128x64``
     - no
   * - str
     - ``LANES`` = 4
     - 109,810
     - none
     - no
   * - regs
     - ``LANES`` = 4
     - 26,744
     - none
     - yes

The other units of the large build have not been synthesized. Four units of the small build synthesize under
the limit. These runs fail the check:

- ``mf`` is 3.6 times the limit. Its W256 twiddle table is split into a cosine and a sine table of 4,096
  bits each, which synthesis keeps in logic, because one table of 8,192 bits was inferred as a ROM and
  refused by the flow's memory check (a ROM cannot be a macro, since the macros cannot be preloaded). The
  tables and the per-path butterflies and multipliers are what remains to be cut.
- ``fe`` is 203 cells over the limit. Its flip-flops are 2,371 with reset and 1,089 without, and most of the
  rest are multiplier and adder cells.
- ``dmap`` is 2.4 times the limit with 9,604 flip-flops, most of them without reset, and wide adder trees.
- ``mxe`` at 8 x 2 is over the limit, about 3,100 cells per PE with the control against the 1,000 in the budget, so the
  reduced layout size must be smaller (for example 4 x 2) or the PE smaller.
- ``fsc`` is three times the limit with 13,811 flip-flops, 5,894 of them with reset.
- ``seq`` is 3.3 times the limit with 22,080 flip-flops. Its four window store banks hold exactly
  4,096 bits each in the small build, so they stay flip-flops, 16,384 of them. In the large build the
  banks are 16,384 bits each and map to register files, and the unit drops to 57,874 cells.
- ``str`` passes in the small build but is 2.7 times the limit in the large build, which
  produces up to four T/2 samples per clock.
- ``pp`` is 1.9 times the limit at the small build's 32 x 4 array, with 7,695 flip-flops.
