Implementation
==============

We take each block on its own through the OpenROAD flow on ASAP7, with one clock ``clk`` at
3.0 ns (333 MHz). One ``syn/config.mk`` and one ``syn/constraint.sdc`` serve every block. The
block is named by ``BLOCK`` (its top module) and its sources by ``BLOCK_F`` (a file list, by
default ``rtl/tri_cluster.f``), so a block is run with the same settings whether it is a unit
or a tile. The RAM wrappers in ``rtl/lib`` instantiate the ``fakeram7_2048x39`` and
``fakeram7_256x256`` macros and the DMA's two-port ``fakeregfile_64x64``, which synthesis treats as black boxes with their Liberty and LEF
views. The simulation models under ``rtl/sim`` are never read.

Running the flow
----------------

``syn/flow.mk`` provides the targets below. It needs ``FLOW_HOME`` to point to the flow (the folder
holding its ``Makefile``).

.. list-table::
   :header-rows: 1

   * - Command
     - What it runs
     - Fails when
   * - ``make synth BLOCK=<top>``
     - the flow's Yosys synthesis, then ``syn/timing.tcl`` on the synthesized netlist at both
       corners
     - a flow step fails, or the worst setup slack is negative at either corner
   * - ``make synth-timing BLOCK=<top>``
     - ``syn/timing.tcl`` again on the netlist of the last ``make synth`` of the block, at both
       corners or at the one named by ``TIMING_CORNER``, without the register-to-register
       report when ``TIMING_REG2REG=0``
     - no synthesized netlist, or a negative setup slack at a timed corner
   * - ``make synth-modules BLOCK=<top>``
     - cells and area of each module of the last ``make synth`` of the block, with its
       submodules, and its number of instances in the block
     - no synthesized netlist
   * - ``make paths BLOCK=<top>``
     - ``syn/paths.tcl`` on the netlist of the last ``make synth`` of the block, which prints
       the worst path of each path group it defines for that block
     - no synthesized netlist, a group that matches no object or has no path
   * - ``make module-timing BLOCK=<top> MODULE=<module>``
     - ``syn/timing.tcl`` on one module of the netlist of the last ``make synth`` of the block,
       linked as the top with the same constraints at its own ports
     - no synthesized netlist, or no module of that name
   * - ``make pnr BLOCK=<top>``
     - the whole flow to ``finish`` (placement, clock tree, routing, fill, GDS), then
       ``make pnr-check``
     - a flow step fails, or ``make pnr-check`` fails
   * - ``make pnr-resume BLOCK=<top>``
     - the flow of the last ``make pnr`` of the block from its last finished step, with the
       same source copy and ``BLOCK_PARAMS``, then
       ``make pnr-check``
     - the same as ``make pnr``
   * - ``make pnr-check BLOCK=<top>``
     - ``syn/timing.tcl`` on the routed design of the last ``make pnr`` of the block, with
       extracted parasitics and propagated clocks, then ``syn/results.sh`` on its work folder
     - no routed design, a missing or unparsed report, a router DRC violation, an unrouted
       net, or a negative setup or hold slack at either corner
   * - ``make pnr-results``
     - ``syn/results.sh`` on every work folder under ``build/pnr``, which prints one line per
       block (cells, area, slack at both corners, unrouted nets, router violations)
     - the same as ``make pnr-check``, for any of the blocks
   * - ``make xstart BLOCK=<top>``
     - the routed netlist (``6_final.v``) started from X in Icarus with the platform's cell
       models and the RAM models of ``rtl/sim``, by ``dv/gate/xstart.py``
     - a control output is X or Z in one of the 32 cycles after reset, or the netlist is missing

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``BLOCK``
     - none
     - top module of the run
   * - ``BLOCK_F``
     - ``rtl/tri_cluster.f``
     - file list, relative to the repository
   * - ``FLOW_CORES``
     - 2
     - threads given to OpenROAD
   * - ``TIMING_FROM``
     - empty
     - register name patterns whose worst path is reported as well (for example
       ``"p2_old_reg* p2_operand_reg*"`` for the AMO operands of the bank)
   * - ``BLOCK_PARAMS``
     - empty
     - parameters of the top module, as name and value pairs (for example
       ``"ENABLE_VECTOR 0"``), recorded in ``src/revision.txt`` and printed by ``syn/results.sh``
   * - ``TIMING_CORNER``
     - empty (both)
     - ``WC`` or ``BC``: ``make synth``, ``make synth-timing`` and ``make module-timing`` read
       and time that corner only, and write ``timing_<stage>_<corner>.txt`` and its log. The
       full cluster is timed this way, because OpenROAD timing its netlist at both corners
       outgrew the 23 GB build machine
   * - ``TIMING_REG2REG``
     - 1
     - 0 leaves the worst register-to-register path out of the timing log, which then says
       so. The full cluster's WC timing needs it: OpenROAD was killed for memory while
       collecting every register pin for that report

Every run starts by copying ``rtl/`` and ``syn/`` into ``src/`` of its work folder
(``build/syn/<top>/`` or ``build/pnr/<top>/``), with the time and the git revision in
``src/revision.txt``. The flow reads only that copy, so RTL edits made during a run do not
reach it. A new run of the same block deletes the folder first. The results are in the flow's
usual places under the work folder:

.. list-table::
   :header-rows: 1

   * - File (under ``reports/asap7/<top>/base/``)
     - Contents
   * - ``synth_stat.txt``
     - cells and area after synthesis, by cell type
   * - ``timing_synth.txt``, ``timing_final.txt``
     - worst and total negative slack for setup and hold at each corner, instance counts,
       and after routing the number of unrouted nets (``timing_synth_WC.txt`` and
       ``timing_synth_BC.txt`` for one corner, ``timing_module.txt`` for one module)
   * - ``5_route_drc.rpt``
     - violations left by the detailed router

The worst paths themselves are printed in the log of the timing step
(``logs/asap7/<top>/base/timing_synth.log`` or ``timing_final.log``): the worst setup path
at WC, the worst register-to-register path, the 30 worst endpoints, the worst hold path at BC,
and the worst paths out of and into the RAM macros.

Settings
--------

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - the RTL is read by the same frontend as in ``make elab``
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - the coarse Yosys pass leaves ABC out, and the flow maps with ABC afterwards
   * - ``ADDER_MAP_FILE``
     - empty
     - no platform adder map
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - the two fakeram macros and ``fakeregfile_64x64``
     - a block without one of them simply leaves it unused
   * - ``CORNER``, ``CORNERS``
     - ``WC``; ``WC BC``
     - WC is SS at 0.63 V and 100 C, BC is FF at 0.77 V and 25 C
   * - ``WC_LIB_FILES``, ``BC_LIB_FILES``
     - the corner's cells and the macros
     - the fakeram Liberty has one corner, so it is read at both
   * - ``MACRO_PLACE_HALO``
     - 2 2 (um)
     - keeps standard cells 2 um away from each RAM
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - the macros have no GDS
   * - ``CORE_UTILIZATION``, ``CORE_ASPECT_RATIO``
     - 40 %, 1 (2 for ``tri_bank``)
     - the bank's two RAMs are 166.6 um tall and stand side by side
   * - ``CORE_UTILIZATION`` for ``tri_net``, ``tri_net_sys_port`` and ``tri_icache``
     - 20 %, 25 %, 30 %
     - the network at two tiles and the system node port need the die's edge for their pins,
       and the instruction cache's data RAM has its 525 pins on one 84 um edge, where the
       first layout at 40 % left the router 18,876 violations after its first pass
   * - ``SYNTH_HIERARCHICAL``
     - 1 for ``tri_tile`` and ``tri_cluster``
     - ABC maps each kept module on its own (see the cluster below)
   * - ``SYNTH_CANONICALIZE_TCL``
     - ``syn/share_modules.tcl`` for ``tri_tile`` and ``tri_cluster``
     - merges identical module copies before synthesis (see the cluster below)
   * - ``SYNTH_FLATTEN_MODULES``
     - ``tri_dma`` for ``tri_cluster``
     - the named module is one level of the netlist with its submodules flattened into it
       (see the cluster below)
   * - ``SYNTH_MEMORY_MAX_BITS``
     - 8192
     - the 128 event counters of ``tri_ctrl`` are one array of 8192 flip-flops to Yosys, and
       every counter can step in the same cycle, so they cannot be a RAM
   * - ``HOLD_SLACK_MARGIN``
     - 50 ps
     - the routed ``tri_sync`` and ``tri_axi`` missed hold at BC by a few picoseconds that
       the repair before detailed routing did not see, and ``tri_axi`` still missed with
       20 ps (Layouts)
   * - ``HOLD_SLACK_MARGIN`` for ``tri_net_req_link``, ``tri_net_reg_link`` and
       ``tri_net_sys_port``
     - 20 ps
     - nearly every path of these units starts or ends at a port, and repairing all of them
       to 50 ps needs more buffers than the repair may add (``RSZ-0060``), although the request
       and register links had reached +35.3 and +31.9 ps on every endpoint in that repair

The flow runs with a short ``TMPDIR``, because the ABC step of Yosys can hang under a long one.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - clock ``clk``
     - 3000 ps period, ideal before the clock tree, propagated after it
   * - input delay on every port but ``clk``
     - max 600 ps (20 % of the period), min 40 ps, both after the clock at the reference
       register
   * - output delay on every port
     - max 600 ps, min -40 ps, both after the clock at the reference register

A block therefore has 1800 ps for a path from an input port to an output port and 2400 ps from
an input port to a register or from a register to an output port. There is no timing
exception in ``constraint.sdc``.

The port delays are referred to the clock at one flip-flop of the block, its reference register
(the first clock pin by name), with ``-reference_pin``. On a chip the top-level clock tree
brings the clock to the registers of neighbouring blocks at about the same time, and that time
is each block's own tree latency, which changes with the corner. Before the clock tree the
reference register sees the ideal clock, after it the propagated clock of its leaf. A block's
outputs must then change no earlier than 40 ps after its reference register's clock, and its
inputs are taken to change no earlier than that. 40 ps covers the hold time of this library's
flip-flops (at most 23.5 ps at WC) with room for skew between two leaves, and is about the
clock-to-output time of the fastest flip-flop at BC (32.2 ps for ``DFFHQNx1``) plus an output
buffer.

The earlier constraints gave fixed minimum delays of 150 ps and -150 ps after the clock port,
for a neighbour with a 130 ps tree plus 20 ps. The first routed bank had used 20 ps, its
registers saw the clock 96 ps late, every input bit got a chain of hold buffers, and a later
bank revision ran out of buffers at -117 ps (``RSZ-0060``). The fixed 130 ps failed in the
other direction for the network units. The system node port's two-level tree reaches its
registers after about 74 ps at BC and 148 to 168 ps at WC, so the port missed hold both on its
outputs at BC (133.9 ps arrival against 150 ps) and behind its inputs at WC (173.1 ps against
191.0 ps). Referred to its reference register, the same placed port has +21.8 ps on those
outputs and +20.0 ps behind those inputs before any hold repair.

The change also moves the maximum delays by the reference register's clock latency. Before the
tree that latency is zero, so the figures of ``make synth`` change only on paths from an input
port, which lose the 130 ps of ideal latency that ``syn/timing.tcl`` gave the registers before,
and on paths to an output port, which gain it. Every block in the synthesis table below has
more than 430 ps of setup slack, so none can fall under the 300 ps budget by this change. The
synthesis figures below were measured with the earlier constraints and have not been rerun.

Blocks laid out with the earlier constraints were rerun or timed again where their routed
database was still at hand (Layouts). ``syn/timing.tcl`` times a netlist before placement
with the ideal clock at every register and with ``rst_n`` left out (``set_false_path -from
rst_n`` in the report script only), because the reset fans out to every control register
without buffers until placement. The routed report times it. Timing of the synthesized netlist
has no wires, so it is optimistic. Hold is fixed by the flow after the clock tree, so
``make synth`` checks setup only.

Results
-------

All blocks but the tile were run with their default parameters, which are those of the
default build (vector units, SECDED and PMP present). The tile was run with ``ENABLE_VECTOR``
at 0, as described in its section. Slack is in ps. Cells and area are those of Yosys
(``synth_stat.txt``) and include the RAM macros, 3355 um\ :sup:`2` each for
``fakeram7_2048x39``, 2750 um\ :sup:`2` for ``fakeram7_256x256`` and 229.3 um\ :sup:`2` for
``fakeregfile_64x64``.

.. list-table:: Synthesized netlist, ``make synth BLOCK=<top>``
   :header-rows: 1

   * - Block
     - Cells
     - Area (um\ :sup:`2`)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Result
   * - ``tri_bank``
     - 4997 (2 RAMs)
     - 7408
     - 1339.2
     - 38.1
     - 1711.1
     - 3.9
     - met
   * - ``tri_core``
     - 57020
     - 7136
     - 1023.7
     - 13.4
     - 1477.6
     - 7.3
     - met, with the fast check of vector accesses
   * - ``tri_icache``
     - 50292 (1 RAM)
     - 9014
     - 1349.0
     - 26.2
     - 1586.4
     - -0.9
     - met
   * - ``tri_vec``
     - 211173
     - not read
     - 973.5
     - 54.7
     - 1402.6
     - not read
     - met, with eight in-flight tags (205,357 cells before them)
   * - ``tri_vlsu``
     - 54135
     - 6859
     - 1164.8
     - not read
     - not read
     - 23.2
     - met, with four instructions in flight
   * - ``tri_dma``
     - 68742 (8 register files)
     - not read
     - 1114.9
     - 21.2
     - not read
     - not read
     - met, with the quad FIFO (62,167 cells before it), above the 40,000 cells of a block
       laid out whole
   * - ``tri_tilexbar``
     - 98509
     - 11587
     - 716.2
     - 14.5
     - 1287.6
     - 6.7
     - met, above the 60,000-cell budget, with the bulk tiers and eight-entry lane buffers
       (88,945 cells before them)
   * - ``tri_sysnode_host``
     - 10773
     - not read
     - 1614.5
     - not read
     - not read
     - not read
     - met
   * - ``tri_tile`` without vector units
     - 373421 (17 RAMs)
     - 102655
     - 553.5
     - 22.3
     - 1337.6
     - -0.9
     - met, with the 300 ps budget (run 3 below)

The tile run before the request-path change (376,154 cells) failed setup at WC by 1454.7 ps
(TNS -3533987 ps). Its figures need three remarks:

- We stopped the run in the floorplan step, whose timing repair had worked on the failing paths
  for four minutes without closing them. At that time ``make synth`` still went on to the
  floorplan. The figures come from ``syn/timing.tcl`` on the synthesized netlist of that run,
  which is what ``make synth`` now reports.
- The run came before the minimum port delays and the pre-tree latency above were in place,
  so its hold figures are not given, and its arrival times have no latency on the registers.
  Its setup paths from input to output and from register to register do not depend on either
  change.
- The tile was synthesized with ``SYNTH_MEMORY_MAX_BITS=5376`` given on the command line. The
  instruction cache tags (``tag_reg``, 256 x 21 bits in ``tri_icache_tags``) are inferred as one
  array of 5376 bits, which the flow refuses above 4096 bits. They are flip-flops either way. The
  tags have since been split into one array per way, so ``make synth BLOCK=tri_tile`` now runs
  as committed, but it has not been rerun. With ``SYNTH_HIERARCHICAL = 1`` the tile keeps its cores, banks, cache and crossbar
  as modules, and its cell count includes every instance.

Full cluster
~~~~~~~~~~~~

``make synth BLOCK=tri_cluster`` synthesizes the default build (vector units, SECDED and PMP
present) hierarchically. The slang frontend elaborates one module per instance, 2,416 design
modules on commit fb0d742. ``syn/share_modules.tcl`` writes the elaborated design out, and
``syn/share_modules.py`` merges the copies that are equal once the numbers in the names of
their internal objects are set aside, so that 323 design modules remain (the report
``synth_shared_modules.txt`` lists them). One core, vector unit, load-store unit, cache and
bank module then serve every instance, because the hart and tile numbers are ports of
``tri_core`` and ``tri_vlsu`` and no longer parameters. Modules with more than one copy left
differ in their parameters: ``tri_tile``, ``tri_tilexbar`` and ``tri_xbar_rsp_steer`` by
``TILE_ID`` (four each), the network links by their destination tile, the DMA channel by its
source number, and a few queues, skid buffers and vector lanes by their widths.

The same script then decides the levels of the netlist. It marks ``tri_tile``, ``tri_core``,
``tri_vec``, ``tri_vlsu``, ``tri_icache``, ``tri_bank`` and ``tri_tilexbar`` to be kept, each
with its submodules flattened into it, and flattens the submodules of ``tri_dma``
(``SYNTH_FLATTEN_MODULES`` in ``syn/config.mk``), so that ABC maps each of these units as one
netlist, as when the unit is synthesized on its own. The platform's ``SYNTH_MINIMUM_KEEP_SIZE``
of 1000 gate equivalents keeps the system node's units, the network and its links as levels
and flattens the rest into their parents, which leaves 35 modules below the cluster.

The run of ``make synth BLOCK=tri_cluster FLOW_CORES=4`` on commit fb0d742 took 1 min 23 s to
elaborate and merge, 51 min 56 s in Yosys with a peak of 2.9 GB (ABC 39 min of it), and 3 min
2 s with a peak of 14.5 GB to read the netlist into OpenROAD, which flattens it into 6,347,118
instances. The timing step of that run, at both corners, was killed by the kernel for memory
with OpenROAD at 23.2 GB, and nothing else of size ran then but the mutant stage of a CI run.
The netlist was therefore timed one corner at a time with ``make synth-timing
BLOCK=tri_cluster TIMING_CORNER=WC TIMING_REG2REG=0`` and ``TIMING_CORNER=BC``. Without a swap
file, a WC run with the register-to-register report was killed in that report and a BC run
in its list of worst endpoints, each after writing its summary. With a 16 GB swap file added
to the build machine, both runs above passed, in 7 and 8 minutes.

.. list-table:: Modules of the cluster netlist, ``make synth-modules BLOCK=tri_cluster`` and ``make module-timing BLOCK=tri_cluster MODULE=<module>``
   :header-rows: 1

   * - Module
     - Instances
     - Cells each
     - Area each (um\ :sup:`2`)
     - Setup WC (ps)
     - Hold BC (ps)
   * - ``tri_tile`` of tile 0
     - 1 (4 tiles)
     - 1482451 (17 macros)
     - 233842.0
     - 479.8
     - -0.9
   * - ``tri_core``
     - 16
     - 57534
     - 7162.9
     - 882.9
     - 7.3
   * - ``tri_vec``
     - 16
     - 212705
     - 24595.7
     - 995.6
     - 23.2
   * - ``tri_vlsu``
     - 16
     - 52054
     - 6654.3
     - 1308.3
     - 23.2
   * - ``tri_icache``
     - 4
     - 50412 (1 macro)
     - 8974.2
     - 1295.4
     - -0.9
   * - ``tri_bank``
     - 32
     - 5371 (2 macros)
     - 7434.4
     - 1319.4
     - 3.9
   * - ``tri_addr_map``
     - 33
     - 473
     - 52.1
     - 1105.2
     - 5.5
   * - ``tri_tilexbar`` of tile 0
     - 1
     - 97962
     - 11528.1
     - 793.0
     - 6.7
   * - ``tri_tilexbar`` of tile 1
     - 1
     - 97401
     - 11471.2
     - 755.3
     - 3.6
   * - ``tri_tilexbar`` of tile 2
     - 1
     - 98836
     - 11604.4
     - 721.4
     - 3.6
   * - ``tri_tilexbar`` of tile 3
     - 1
     - 97720
     - 11483.1
     - 732.2
     - 6.7
   * - ``tri_net``
     - 1
     - 225700
     - 28307.3
     - 1064.3
     - 12.1
   * - ``tri_ctrl``
     - 1
     - 71194
     - 9681.6
     - 1159.4
     - 23.7
   * - ``tri_dma``
     - 1
     - 67875 (8 macros)
     - 10471.0
     - 1114.5
     - 21.2
   * - ``tri_sync``
     - 1
     - 13468
     - 1647.4
     - 1304.2
     - 23.2
   * - ``tri_sysnode_hostrsp``
     - 1
     - 13922
     - 1983.8
     - 1472.0
     - 23.2
   * - ``tri_sysnode_host``
     - 1
     - 10717
     - 1357.3
     - 1570.8
     - 23.2
   * - ``tri_sysnode_regbus``
     - 1
     - 1221
     - 156.3
     - 1398.3
     - 23.2
   * - ``tri_axi_slave``
     - 1
     - 9393
     - 1321.2
     - 1755.0
     - 12.1
   * - ``tri_axi_master``
     - 1
     - 3753
     - 529.1
     - 1566.9
     - 12.1
   * - ``tri_cluster`` (whole)
     - 1
     - 6347118 (76 macros)
     - 990798.1
     - 479.8
     - -0.9

Cells and area include the submodules and the macros. The tiles have 1,481,890 to 1,483,325
cells. The slack of each module comes from ``make module-timing BLOCK=tri_cluster
MODULE=<module>``, which times the module's netlist from the cluster run on its own, with the
block's input and output delays at its ports, so a path that enters or leaves the module is
timed against those delays rather than against its real neighbours. Each took under a minute,
and the tile 4 min at 9 GB. The whole cluster's row is its own timing, below. Every module keeps
more than 300 ps at WC. Tile 0 keeps 479.8 ps, on the same path as the whole cluster, and the
least of the units is ``tri_tilexbar`` of tile 2 with 721.4 ps. Hold at BC is before the clock
tree and hold repair. A module named by its instance path takes a backslash before each
bracket, as in ``MODULE='tri_tile$tri_cluster.gen_tile\[0\].u_tile'``.

``syn/timing.tcl`` times the assembled netlist whole, at WC and BC with ``constraint.sdc``.
The first timing of an earlier cluster netlist failed setup at WC by 4394.2 ps (-162.8 ps at
BC) on the cluster's synchronized reset. The last register of ``u_rst_sync`` drives the reset
of every control register through one buffer of fanout 2,393 (3,786 ps) before placement, as
the reset port does in a block. The script leaves the paths from the reset port out of the
timing before placement for that reason, and it cuts the paths from ``u_rst_sync.stage_reg``
in the same way. The reset tree is timed only after placement, which has not been run for the
cluster.

.. list-table:: Cluster netlist timed whole, ``make synth-timing BLOCK=tri_cluster TIMING_CORNER=WC TIMING_REG2REG=0`` and ``TIMING_CORNER=BC``, commit fb0d742
   :header-rows: 1

   * - Cells
     - Area (um\ :sup:`2`)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Result
   * - 6,347,042 and 76 macros
     - 993,120
     - 479.8
     - 2.6
     - 1766.0
     - -0.9
     - met, with the 300 ps budget

The worst path at WC runs in tile 0 from the fetch PC register of core 2 through the core's
logic, through seven buffers in series that each drive 8 to 10 loads, then through 24 cells
of the instruction cache, and ends at the chip enable of the cache's data RAM, arriving at
2600.2 ps. The 30 worst endpoints are that enable and the cache's port and miss registers in
the four tiles (479.8 to 494.1). The worst path out of a
RAM runs from a bank RAM of tile 1 to a core's store data register (1219.2), and the worst
path into a RAM is the worst path above. The register-to-register report was left out
(``TIMING_REG2REG=0``). Hold at BC is -0.9 ps before the clock tree and the flow's hold
repair, from the cache refill data register to the RAM data input, as in the tile runs, with a
total negative slack of -654.6 ps.

First attempt
~~~~~~~~~~~~~

The first run, on an earlier tree, kept tri_dma's descriptor unit, 2D mapper and staging unit
as levels of the netlist and did not keep the tile. It gave 6,683,688 cells and 76 macros,
and 216.8 ps of setup slack at WC, 83.2 ps short of the budget. Its worst path ran inside DMA
channel 0 from a register of the descriptor unit ``u_desc`` through ten fanout buffers in series
(498 ps), the channel's next-address logic, the mapper and the staging unit's space check into
``u_stage/reserved_reg[4]``. ABC maps the levels of a netlist one at a time, so it could not
restructure that path across them, while ``tri_dma`` synthesized flat on its own kept
1164.4 ps. Timed on its own from that netlist, ``tri_dma`` kept 103.9 ps. Flattening the DMA
into one level is what the run above changes, and the DMA no longer appears among the 30 worst
endpoints (1114.5 ps as a module).

A first run with these settings, on commit 4893032, was stopped after 2 h 30 min in Yosys's
``share`` pass of the second coarse synthesis, with no netlist. The script then marked only
``tri_tile`` to be kept. The flow's size rule (``keep_hierarchy -min_cost``, which decides
which modules stay levels) does not look inside a module that is already marked, so every unit
of the tile was flattened into ``tri_tile``, and each tile was one module of about 1.5 million
cells, with 816 cells for ``share`` to consider. Marking the tile's units as well, as above,
brought ``share`` down to about two minutes.

Layouts
-------

A block is laid out whole by ``make pnr BLOCK=<top>`` with its default parameters, or at the
reduced size its row names, and
``make pnr-results`` prints its routed figures. A layout is met when every net is routed, the
detailed router leaves no violation, and the setup and hold slack at WC and BC are not
negative, all timed after routing with extracted parasitics. The blocks of up to 40,000 cells
are laid out whole and the larger ones unit by unit, each below about 60,000 cells, because
60,000 cells take about 18 GB to route on ASAP7.

We lay out one block at a time, on a build machine shared with simulation jobs: the first
runs with two threads (``FLOW_CORES=2``) at low priority, and those from the second attempt
of ``tri_sync`` on with six (``FLOW_CORES=6``, the third ``tri_axi`` with four), ``tri_ctrl``, ``tri_vec_perm`` and ``tri_net``
with seven. The run time is the wall-clock time of ``make pnr`` and depends more on that load
than on the block. The detailed router of ``tri_ctrl`` took 23 min and peaked at 14.9 GB, that
of ``tri_vec_perm`` 22 min and 12.9 GB. That of ``tri_vec_regfile`` at ``WIDTH`` 64 took
1 h 37 min on six threads beside simulation and synthesis jobs and peaked at 14.2 GB. Its
first pass left 24,145 violations, the next two left 5,660 and 5,534, and the following three
147, 5 and 0. The first attempt, on commit fc2d8bb, had been stopped for time in the second
pass. The cells are the standard cells after routing without
fill and tap cells, and the area adds the RAM macros to them, as ``make pnr-check``
counts them. The utilisation is the share of the core taken by cells and macros in the flow's
final report (``logs/asap7/<top>/base/6_report.log``) of the same run. Slack is in ps.

.. list-table:: Routed blocks, ``make pnr BLOCK=<top>`` and ``make pnr-results``
   :header-rows: 1

   * - Block
     - Cells
     - Area (um\ :sup:`2`)
     - Die (um)
     - Utilisation
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Unrouted nets
     - Router violations
     - Result
     - Run time
   * - ``tri_bank``
     - 5108 and 2 RAMs
     - 7499.4
     - 100.7 x 197.3
     - 41 %
     - 1019.5
     - 11.4
     - 1641.1
     - 15.2
     - 0
     - 0
     - met
     - 1 h 50 min
   * - ``tri_sync``, attempt 1
     - 12714
     - 1629.9
     - 68.2 x 68.2
     - 40 %
     - 851.2
     - 65.7
     - 1350.7
     - -5.5
     - 0
     - 0
     - miss, hold at BC
     - 1 h 18 min
   * - ``tri_sync``, attempt 2, hold margin 20 ps
     - 12749
     - 1632.4
     - 68.2 x 68.2
     - 40 %
     - 843.6
     - 67.6
     - 1347.4
     - 0.6
     - 0
     - 0
     - met
     - 33 min
   * - ``tri_axi``, attempt 1
     - 14250
     - 1965.7
     - 70.9 x 70.9
     - 45 %
     - 1466.8
     - 30.7
     - 1649.4
     - -4.2
     - 0
     - 0
     - miss, hold at BC
     - 35 min of steps, see below
   * - ``tri_axi``, attempt 2, hold margin 20 ps
     - 14783
     - 2004.6
     - 70.9 x 70.9
     - 45 %
     - 1462.8
     - 49.5
     - 1647.6
     - -2.3
     - 0
     - 0
     - miss, hold at BC (listed after two attempts)
     - 30 min
   * - ``tri_axi``, attempt 3, hold margin 50 ps
     - 16897
     - 2158.7
     - 70.9 x 70.9
     - 45 %
     - 1464.2
     - 82.2
     - 1641.3
     - 28.2
     - 0
     - 0
     - met
     - 1 h 3 min of router, killed, then resumed
   * - ``tri_sysnode_regbus``, earlier port delays
     - 2347
     - 231.6
     - 23.8 x 23.8
     - 62 %
     - 1269.6
     - 86.6
     - 1561.9
     - 9.3
     - 0
     - 0
     - met
     - 8 min
   * - ``tri_sysnode_regbus``, commit 9e4963c
     - 2115
     - 214.7
     - 23.8 x 23.8
     - 57 %
     - 1239.7
     - 87.9
     - 1548.6
     - 47.4
     - 0
     - 0
     - met
     - 4 min
   * - ``tri_sysnode_host``, before the per-word lanes
     - 8958
     - 1003.5
     - 50.5 x 50.5
     - 47 %
     - 1031.3
     - 51.8
     - 1426.3
     - 1.4
     - 0
     - 0
     - met
     - 19 min
   * - ``tri_sysnode_host``, commit 4893032
     - 12821
     - 1543.6
     - 62.3 x 62.3
     - 46 %
     - 1087.9
     - 66.3
     - 1634.7
     - 28.5
     - 0
     - 0
     - met
     - 12 min
   * - ``tri_sysnode_host``, commit 9e4963c
     - 11714
     - 1462.9
     - 62.3 x 62.3
     - 44 %
     - 1239.5
     - 61.9
     - 1662.5
     - 40.9
     - 0
     - 0
     - met
     - 12 min
   * - ``tri_sysnode_hostrsp``, earlier port delays
     - 17845
     - 2316.2
     - 74.9 x 74.9
     - 47 %
     - 1180.7
     - 52.0
     - 1586.3
     - 2.6
     - 0
     - 0
     - met
     - 32 min
   * - ``tri_sysnode_hostrsp``, commit 9e4963c
     - 16037
     - 2184.4
     - 74.9 x 74.9
     - 44 %
     - 1318.5
     - 57.4
     - 1584.9
     - 47.2
     - 0
     - 0
     - met
     - 16 min
   * - ``tri_ctrl`` at ``PERF_HARTS`` 8, commit 43288f4
     - 38740
     - 5504.1
     - 121.4 x 121.4
     - 40 %
     - 567.5
     - 125.7
     - 1164.0
     - 36.0
     - 0
     - 0
     - met
     - 40 min
   * - ``tri_vec_perm``, commit b30fbea
     - 34592
     - 4453.1
     - 108.7 x 108.7
     - 41 %
     - 1189.8
     - 99.9
     - 1818.7
     - 38.0
     - 0
     - 0
     - met
     - 33 min
   * - ``tri_vec_regfile`` at ``WIDTH`` 64, attempt 2, commit 1645b2e
     - 43319
     - 4993.2
     - 114.7 x 114.7
     - 41 %
     - 815.5
     - 117.9
     - 1264.3
     - 24.7
     - 0
     - 0
     - met
     - 1 h 56 min
   * - ``tri_net_rsp_link``, one response link of the network, commit d54b36d, earlier port delays
     - 13974
     - 1615.1
     - 68.8 x 68.8
     - 39 %
     - 957.3
     - 88.3
     - 1412.4
     - 28.6
     - 0
     - 0
     - met
     - 20 min
   * - ``tri_net_rsp_link``, commit d3667d7
     - 13959
     - 1614.4
     - 68.8 x 68.8
     - 39 %
     - 985.1
     - 99.5
     - 1424.6
     - 49.6
     - 0
     - 0
     - met
     - 38 min
   * - ``tri_net_req_link``, one request link, commit cad51f5
     - 3117
     - 490.5
     - 36.3 x 36.3
     - 49 %
     - 924.1
     - 57.4
     - 1373.6
     - 19.2
     - 0
     - 0
     - met
     - 10 min
   * - ``tri_net_reg_link``, one register link, commit cad51f5
     - 1235
     - 180.0
     - 23.7 x 23.7
     - 48 %
     - 1695.6
     - 29.9
     - 1751.1
     - 19.0
     - 0
     - 0
     - met
     - 4 min
   * - ``tri_vec_alu_seq``, commit cad51f5
     - 35660
     - 3917.0
     - 103.8 x 103.8
     - 40 %
     - 837.2
     - 87.6
     - 1660.8
     - 48.0
     - 0
     - 0
     - met
     - 56 min
   * - ``tri_vec_md_seq``, commit 9e4963c
     - 47315
     - 5880.5
     - 125.5 x 125.5
     - 40 %
     - 445.2
     - 76.0
     - 1663.4
     - 46.0
     - 0
     - 0
     - met
     - 49 min
   * - ``tri_net_sys_port``, the system node port of one tile, commit d3667d7
     - 2982
     - 507.1
     - 41.1 x 41.1
     - 38 %
     - 2235.2
     - 22.0
     - 2323.8
     - 17.3
     - 0
     - 0
     - met
     - 4 min
   * - ``tri_core``, commit fbadc3e
     - 55790
     - 7224.9
     - 137.5 x 137.5
     - 41 %
     - 426.7
     - 62.5
     - 1401.1
     - 43.5
     - 0
     - 0
     - met
     - 84 min

The network is laid out by its units, each at the size the cluster uses, because the
two-tile network missed twice (Blocks not laid out). On a chip each link sits beside the
tiles it joins. The earlier attempt at the units, on commits 76718de and d54b36d with fixed
minimum port delays, met only with the response link. The request link, register link and
system node port stopped in the hold repair after the clock tree at the repair's buffer
limit (``RSZ-0060``): the request link at +8.0 ps and the register link at +3.0 ps on every
endpoint, short of the 50 ps margin, and the port at -13.0 ps on its outputs and behind its
inputs. With the port delays referred to a reference register (Constraints) and a 20 ps
hold margin for those three, all four units met, with 86, 83 and 487 hold buffers in the
request link, register link and port and 19 in the response link.

``tri_vec_alu_seq``, the vector ALU's sequencer with its SIMD and fixed-point units, is one
of the vector unit's submodules and was laid out whole at its default size. It has 35,660
cells after the layout, against 48,241 in the first cluster netlist of an earlier tree. Its
detailed router took 39 min 47 s on six threads, peaked at 12.7 GB and went from 18,934
violations after the first pass to 0, and ``make xstart BLOCK=tri_vec_alu_seq`` passes
(3 control outputs). ``tri_vec_md_seq``, the multiply and divide sequencer, followed the same
way with 47,315 cells (48,553 in the first cluster netlist). Its router took 28 min 43 s,
peaked at 15.1 GB and started from 13,381 violations, and its X start passes (3 control
outputs). With ``tri_vec_regfile`` and ``tri_vec_perm`` laid out earlier, every large
submodule of ``tri_vec`` now has a layout. The vector unit's top level, which joins them, has
not been laid out on its own.

``tri_core`` was laid out whole at its default size, with the new port delays, on commit
fbadc3e, whose core RTL is that of the current tree. Its detailed router took 44 min 25 s on
six threads beside a CI run pinned to the other two CPUs, peaked at 18.3 GB and went from
19,754 violations after the first pass to 0. Its worst setup path at WC keeps 426.7 ps after
routing, against 916.4 ps in the synthesis of the same core RTL on commit c959c27 (Netlists
of the tile's units), and ``make xstart BLOCK=tri_core`` passes
(5 control outputs).

The change of the port delays touches every block, and the blocks above with no commit
naming the later constraints were laid out with the earlier ones. Two of them still had their
routed databases and were timed again with the new ``constraint.sdc`` by
``make pnr-check BLOCK=<block> TIMING_SDC=syn/constraint.sdc``, which reads it over the
routed design's own constraints (with those alone it reproduces the routed figures exactly). ``tri_vec_regfile`` at ``WIDTH`` 64 keeps +815.5 and +1264.3 ps of setup at WC and BC,
and its hold changes from +117.9 and +24.7 ps to +80.4 and +15.3 ps. The earlier
``tri_net_rsp_link`` keeps its setup and gains hold (+98.9 and +49.6 ps). ``tri_bank``,
``tri_sync``, ``tri_axi``, ``tri_ctrl`` and ``tri_vec_perm`` have not been laid out or timed
again with the new constraints, so their figures are those of the earlier ones. The three
system node units were laid out again with them on commit 9e4963c and met, and their X starts
pass (7, 4 and 2 control outputs).

.. list-table:: Blocks not laid out
   :header-rows: 1

   * - Block
     - Size
     - State
   * - ``tri_icache``
     - default (50,292 cells after synthesis)
     - started and stopped for time in the detailed router's second pass: 52,876 instances
       placed at 41 % use, and the router's first pass took 24 min 48 s on six threads with
       a peak of 16.7 GB and left 18,876 violations. No result. ``syn/config.mk`` now
       gives it 30 % use (Settings), and it has not been run again with it
   * - ``tri_tilexbar``
     - reduced to two tiles (53,282 cells after synthesis of attempt 2 of the crossbar, 88,945
       at full size then and 98,509 now)
     - not run
   * - ``tri_net``
     - reduced to two tiles (41,576 cells after synthesis, 227,631 at full size then)
     - attempt 1 stopped at pin placement: its 6,122 pins need a die perimeter of 588 um,
       and at 40 % use the die had 479 um (4,924 pin positions). Attempt 2, on commit
       7a7a84c with 20 % use (``syn/config.mk``, a die of 167.0 x 167.0 um), placed the pins
       and the cells and stopped in the hold repair after the clock tree: 4,858 endpoints
       missed hold by up to 281.2 ps (TNS -500,252 ps). The worst of them are registers that
       take an input port directly, such as ``quad_first_reg``, whose input sees the 150 ps
       minimum delay of the SDC. The tree has six buffer levels, with an average wire of 264 um to
       each of its 5,292 sinks. After 9,408 hold buffers the repair stopped at the flow's
       buffer limit (RSZ-0060) with -228.5 ps left. Listed after two attempts: a miss, with
       no routed figures
   * - ``tri_vlsu``
     - default (51,754 cells after synthesis)
     - attempt 1, on commit 47ba5b7, stopped for time in the detailed router: placed at 42 %
       use in a core of 16,531 um\ :sup:`2`, global routing without overflow (24 % of the
       routing resources used), and the router's first pass took 14 min 8 s on six threads
       with a peak of 19.7 GB and left 37,355 violations. Fourteen more passes brought them to
       16,010 after the first, 1,086 after the fourth, 294 after the seventh and 103, 100 and
       99 after the last three, which ran on about one thread for three to ten minutes each.
       The run was stopped there, after 95 min in the router. No result
   * - ``tri_dma``
     - by its channel ``tri_dma_chan``, of which the block holds two that differ only in a
       source constant (67,875 cells and 8 macros for the block in the cluster netlist)
     - not run, because only one layout or cluster synthesis runs at a time

Reduced register file and control block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two units above 60,000 cells have no smaller parts to lay out, so each needs a parameter that
builds fewer copies of its repeated part, for layout only, while the cluster builds them at
full size. ``tri_vec_regfile`` takes ``WIDTH``, the bit columns of every register it holds,
which are independent of each other, and was synthesized at 64 from the current source.

``tri_ctrl`` takes ``PERF_HARTS``, the harts whose eight event counters are built. The
counters of the other harts read as zero and ignore writes, and their event inputs are left
unused. The cluster keeps the default of 16. At 8 harts the block drops 64 of its 128 counters
and comes to 41,047 cells, below the 60,000-cell limit of a unit layout, while the rest of the
block (boot addresses, regions, error status and injection) stays whole.

We checked this size with ``make lint`` (Verilator ``-Wall`` and slang on ``tri_ctrl`` at
``PERF_HARTS`` 8) and with ``make unit-sysnode_reduced`` (``sysnode.rst``), which passes its
20 cases. The change moved the line of mutant M24, and its equivalence proof passed again with
``make mutants-equiv IDS=M24``. Both sizes were synthesized from the same source. The worst
setup path at WC at either size runs from the register address port through the read
multiplexer to ``s_reg_rdata``. Hold is before the clock tree and the flow's hold repair.

``make pnr BLOCK=tri_ctrl BLOCK_PARAMS="PERF_HARTS 8"`` laid out this size with every check
met (Layouts), and its routed netlist passes ``make xstart BLOCK=tri_ctrl``.

.. list-table:: Reduced register file and control block, ``make synth``
   :header-rows: 1

   * - Command
     - Cells
     - Area (um\ :sup:`2`)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
   * - ``make synth BLOCK=tri_vec_regfile BLOCK_PARAMS="WIDTH 64"``
     - 43546
     - 4904.1
     - 1467.2
     - 31.6
     - 1638.3
     - 16.8
   * - ``make synth BLOCK=tri_ctrl``
     - 72308
     - 9826.9
     - 1132.3
     - 19.2
     - 1480.1
     - 9.7
   * - ``make synth BLOCK=tri_ctrl BLOCK_PARAMS="PERF_HARTS 8"``
     - 41047
     - 5509.4
     - 1168.4
     - 28.2
     - 1498.3
     - 22.9

Reduced crossbar and network
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tri_tilexbar`` and ``tri_net`` take the number of tiles from their TILES parameter
(``units.rst``), so each can be built for two tiles with ``BLOCK_PARAMS="TILES 2"``. We
synthesized both blocks at full size and at two tiles from the same commit, and the full-size
crossbar repeats the figures of attempt 2 under Critical paths. Hold is before the clock tree
and the flow's hold repair. Three tiles were not run. The network's links grow with the square
of the tile count, and at three tiles it would keep six of its twelve links, far above
60,000 cells.

.. list-table:: Crossbar and network by size, ``make synth``
   :header-rows: 1

   * - Command
     - Cells
     - Area (um\ :sup:`2`)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Worst path at WC
   * - ``make synth BLOCK=tri_tilexbar``
     - 88945
     - 10133.6
     - 783.0
     - 14.5
     - 1304.6
     - 6.7
     - ``s_net_req[1045]`` to ``m_bank_req[332]``, arriving at 1617.0 ps
   * - ``make synth BLOCK=tri_tilexbar BLOCK_PARAMS="TILES 2"``
     - 53282
     - 6105.6
     - 865.8
     - 14.5
     - 1351.4
     - 6.7
     - ``s_net_req[491]`` to ``m_bank_req[430]``, arriving at 1534.2 ps
   * - ``make synth BLOCK=tri_net``, with the aged bulk pick
     - 231250
     - not read
     - 1089.6
     - not read
     - not read
     - 12.1
     - ``s_net_req_dst[2]`` to ``s_net_req_ready[6]`` (227,631 cells and 1154.4 ps before the
       aged pick)
   * - ``make synth BLOCK=tri_net BLOCK_PARAMS="TILES 2"``
     - 41576
     - 5349.4
     - 1228.1
     - 2.6
     - 1523.3
     - 12.1
     - ``s_net_req_valid[8]`` to ``s_net_req_ready[12]``, arriving at 1171.9 ps

The reduced crossbar keeps the worst path of the full one, from the network ingress through a
remote hart's lane compare and the bank arbitration to a bank port. It is below the 60,000-cell
budget but above the 40,000 cells of a block laid out whole. Much of it does not depend on the
tile count. The eight system node lane buffers alone hold 2,208 of its 4,514 flip-flops (four
entries of 69 bits each), and the vector queues and the local harts' share of the bank
multiplexers stay as they are. The network's worst path runs from a vector unit's request
through its link's lane allocation to the port's ready, which answers in the cycle of the
request by design (``xbar.rst``, Request link).

Routed bank
~~~~~~~~~~~

In the clock tree step of the bank the flow found 233 endpoints with hold violations and
inserted 186 hold buffers. The detailed router left 1320 violations after its first pass and
176, 121, 1 and 0 after the next four. It ran for 1 h 40 min on the loaded machine, with
73 minutes of processor time and a peak of 4.9 GB.

The worst setup path at WC starts at ``u_ram.upper_reg``, the wrapper's register that records
which RAM answered the last read, and runs through the SECDED decoder and the response
multiplexer to ``m_rsp[12]``, arriving at 1380.5 ps. The worst path out of a RAM ends at the
same output with 1096.3 ps of slack. The worst path into a RAM, from ``p2_operand_reg[31]`` to
the data input of ``u_ram.u_low``, keeps 1476.0 ps, and the worst register-to-register path
keeps 1340.1 ps. Hold at BC is tightest on the output ``ecc_row[9]`` (15.2).

On these paths the clock reaches the bank's registers 215 ps after the clock port at WC and
105 ps at BC (``logs/asap7/tri_bank/base/timing_final.log``). The minimum port delays then assumed at
least 130 ps, so at BC the bank's own tree is 25 ps faster than the assumption. We have not
timed the ports again with the smaller figure.

Every flip-flop comes out of this flow's mapping as ``DFFHQx4_ASAP7_75t_R``, so the
sequential area is large (29 % of the core, 19 % of the crossbar).

Routed timer block
~~~~~~~~~~~~~~~~~~

``tri_sync`` misses on hold at BC. Twenty-five outputs fail by up to 5.5 ps (total
-58.0 ps), the 16 bits of ``irq_timer``, eight of ``event_pulse`` and one of
``irq_software``. Each is a register driving its port through one output buffer. The block's
clock tree reaches these registers 86 ps after the clock port at BC, and clock to output and
the buffer add 58 ps, so the output changes at 144.5 ps against the 150 ps that the minimum
output delay demands. The hold repair after the clock tree and after global routing found no
violation, so no buffer was added on these paths. Everything else in the block is met, with
no unrouted net and no router violation. The router left 4017 violations after its first pass
and none after its seventh, in 1 h 3 min.

The block's tree is 44 ps shorter than the 130 ps that the port delays then assumed, so its outputs
change close to the limit, and the estimate before detailed routing does not see a miss of a
few picoseconds.

Routed AXI block
~~~~~~~~~~~~~~~~

``tri_axi`` misses on hold at BC in the same way. The worst endpoint is ``s_axi_rdata[13]``
(-4.2 ps, total -211.5 ps over the read data, write data and response outputs), driven by
``slave.r_slice.m_data[16]`` through one output buffer, with the clock at the register 86.9 ps
after the clock port. Setup is met with 1466.8 ps at WC, on the combinational path from
``s_dma_ar_valid[0]`` through the read address arbiter to ``s_dma_ar_ready[1]``. The clock
tree step found 538 endpoints with hold violations and repaired them. The detailed router left
2689 violations after its first pass and none after its seventh. The run was stopped once in
the router by a restart of the build machine and resumed with ``make pnr-resume`` on five
threads. Its steps took 35 minutes in all, 24 of them in the detailed router.

Both misses are outputs that a short clock tree makes change early, so ``syn/config.mk`` then
set ``HOLD_SLACK_MARGIN`` to 20 ps, and the hold repair after the clock tree and after
global routing works until every path has 20 ps of slack in its estimate. ``tri_bank`` was
laid out without it.

Second layouts with the hold margin
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both blocks were laid out again from the same source with the margin
(``make pnr BLOCK=tri_sync``, ``make pnr BLOCK=tri_axi``, ``FLOW_CORES=6``).

- ``tri_sync`` meets every check. Its tightest hold at BC is 0.6 ps on the timer outputs,
  which missed by 5.5 ps before. The repair after the clock tree found nothing to repair,
  and the one after global routing inserted 35 hold buffers.
- ``tri_axi`` still misses hold at BC, by 2.3 ps on ``m_axi_wdata[80]`` (total -36.9 ps),
  driven by ``master.w_slice.m_data[97]`` through one output buffer with the clock at the
  register 87.0 ps after the clock port. The repair after the clock tree inserted 1,165 hold
  buffers and the one after global routing 154 more, and both ended with 20.0 ps in their
  estimate, so the detailed routing and extraction took about 22 ps from these outputs.
  Everything else is met.

Third layout with a larger margin
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``syn/config.mk`` then set ``HOLD_SLACK_MARGIN`` to 50 ps for every block (three network
units have had 20 ps since, Settings), and ``tri_axi`` was laid out again with it (``make pnr BLOCK=tri_axi``, ``FLOW_CORES=4``). It meets every
check: 16,897 cells, 1464.2 ps of setup and 82.2 ps of hold slack at WC, 1641.3 ps and
28.2 ps at BC, no unrouted net and no router violation (``make pnr-results``). The tightest
BC hold paths are again the registered data outputs, now with about 30 ps. The detailed
router was killed once by the build machine running out of memory and the run was resumed
from global routing with ``make pnr-resume``. ``make xstart BLOCK=tri_axi`` passes on the
routed netlist (18 control outputs known). ``tri_sync`` keeps its layout with the 20 ps
margin, ``tri_bank`` was laid out with none, and the blocks laid out later used 50 ps, apart
from the three network units named in the settings.

Critical paths
--------------

The paths below are those of ``make synth`` at WC unless marked otherwise. Arrival times count
from the clock edge at the clock port, so a path from an input port starts at 600 ps and one
from a register at 130 ps plus its clock-to-output time.

Scratchpad bank (``tri_bank``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- RAM to response: from ``u_ram.u_low`` (218 ps clock to output) through the SECDED decoder and
  the response multiplexer to ``m_rsp[12]``, arriving at 1072.2 ps (slack 1327.8). This is the
  worst path of the block.
- Request into the RAM: from ``s_req[55]`` to the enable pin ``ce_in`` of ``u_ram.u_high``,
  arriving at 1156.3 ps, so the bank spends about 556 ps between its request port and the RAM
  pins. The path is the FIFO word match and the write-through decision. The write data and
  address are selected by operation class, and each write source is encoded ahead of the
  select, so neither the match nor the SECDED encoder lies on the data path to the RAM.
- The late SC and the injection hold-off start from registers. ``p1_sc_reg`` to
  ``p2_poison_reg`` arrived at 347.1 ps and the former injection flag ``inject_taken_reg`` to
  the RAM data input at 601.3 ps. The flag has since been removed, and injection is now held
  off by ``inject_done_reg``, the register behind ``ecc_inject_done``. After that change the
  block has 1339.2 ps of slack at WC, and the run printed only the summary, so the paths in
  this list are from the run before it.
- The worst register-to-register path runs from ``u_ram.u_low`` into the write FIFO's data
  (slack 1930.9).
- Hold at BC is tightest from ``ecc_inject_mask[0]`` to the RAM data input (3.9), because the
  RAM's hold time is 50 ps.

Before this change the bank spent about 930 ps from its port to the RAM pins, and its worst
path ran from ``s_req[60]`` through the SC reservation lookup to a combinational
``ecc_inject_done`` (slack 1098.4, 5312 cells).

Core (``tri_core``)
~~~~~~~~~~~~~~~~~~~

The core was run with its decode-stage mapping port (``m_map_addr`` out, ``m_map_dest`` and
``m_map_index`` in).

- With the decode-stage mapping port, the probe, trim and vector bus error ports and
  ``ENABLE_VLSU`` at 1 by default, the core has 51,132 cells. The worst path runs from the
  decode-stage registers through the address adder to ``m_map_addr[18]`` (slack 1074.3, BC
  1577.1). The mapper's answer reaches the request registers with 2464.8 ps to spare, the PMP
  and window checks reach the exception registers with 1253.0 and the ordering table compare
  reaches ``e_vmem_match`` with 1274.3. Between registers the worst path is from
  ``e_rs2_value`` into the multiplier (1215.8). The decode path through the tile's mapper is
  cut at the port, with 600 ps given to the tile on each side.
- ``m_data_req_ready`` reaches ``perf_event[2]`` without a register, which gives the tightest
  hold at BC (7.3).
- Without the ordering table (``ENABLE_VLSU`` at 0, before the load-store ports) the core had
  43,639 cells and 1172.6 ps of slack, on the fetch path from ``m_fetch_rsp_valid`` to
  ``m_fetch_req_valid``.

The decode path is reported by ``make paths BLOCK=tri_core``. Outside the tile the mapper is
not in the netlist, so the path is cut at the mapping port, where the port delays of
``constraint.sdc`` stand in for the mapper. The table below comes from the run without the
ordering table (43,639 cells). The tile run of the next section times the whole path.

.. list-table:: Core decode path, ``make paths BLOCK=tri_core`` at WC
   :header-rows: 1

   * - Group
     - Worst path
     - Arrival (ps)
     - Slack (ps)
   * - decode to the mapping port
     - a decode-stage register through the register read, the bypass and the address add to
       ``m_map_addr[26]``
     - 1211.7
     - 1188.3
   * - decode into the request registers
     - the same start through the add, the PMP and window checks and the exception priority
       to ``e_exc_tval[9]``
     - 1830.6
     - 1289.9
   * - mapping port into the request registers
     - ``m_map_dest[0]`` to ``m_data_req_dest[0]``
     - 621.9
     - 2488.7

The start register of the first two groups has lost its name in the mapping (``_78017_``).
The add and the checks take about 1,080 ps from the register's clock pin to the mapping port,
so the tile has about 1,600 ps left for the mapper, the request register's setup and the 300
ps margin.

Instruction cache (``tri_icache``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tile run before this change had its 30 worst endpoints in the cache, from the refill
slot register ``u_refill.fill_slot`` through the slot's line address, the set multiplexers of
the valid and pseudo-LRU bits and the victim choice into ``u_tags.plru_reg``. The fill now
takes its line address from a register loaded at the last beat, and its way from the valid
and pseudo-LRU bits of the set copied in the same cycle. A hit marks its way one cycle late,
from registers (``icache.rst``, Lookup and hits, Refill). The cache alone had not been synthesized
before. The figures below are from ``make synth BLOCK=tri_icache`` and
``make paths BLOCK=tri_icache`` on the committed RTL.

- The worst path is the lookup, from the input ``s_fetch_req_valid[0]`` through arbitration
  and the tag compare to the parked line address ``port_line_reg[105]``, arriving at
  1761.5 ps (slack 1349.0). Between registers the worst path runs from the replay state
  ``parked_reg[3]`` to the refill slot state (slack 1609.3).
- The worst path into the RAM arrives at 1713.1 ps (slack 1366.9), and the RAM output reaches
  ``s_fetch_rsp_data[0]`` at 404.6 ps.
- From the fill and victim registers the worst path ends at a valid bit at 836.2 ps (slack
  2274.9). The pseudo-LRU bits are now reached only from the deferred touch and the fill
  registers, at 914.4 ps (slack 2197.1).
- Before the hit's touch was deferred, with only the fill change, the cache had 50,160 cells
  and 1323.9 ps of slack, with its worst path from the input ``s_fetch_req_valid[2]`` through
  the hit's pseudo-LRU update to ``u_tags.plru_reg[11]``.
- Hold at BC is -0.9 ps from ``u_refill.fill_data`` to the RAM data input, before the clock
  tree and the flow's hold repair.

In the tile the lookup can start in a core's fetch unit (tile runs 2 and 3 below), so the
figures of the cache alone are far better than those of the cache inside the tile.

Vector unit (``tri_vec``)
~~~~~~~~~~~~~~~~~~~~~~~~~

- The worst path runs inside the ALU from the execute-stage register ``u_alu.x_funct6_reg[3]``
  through the fixed-point unit's operation decode to its result register
  (``u_alu.u_fxp.m_result[19]``, slack 1018.8).
- The credit pulse ``s_vec_credit`` leaves a flop directly, which gives the tightest hold at BC
  (23.2).

Tile crossbar (``tri_tilexbar``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first crossbar mapped and arbitrated in the execute cycle and failed setup at WC (-241.5
ps, 553 bank request endpoints, 103,074 cells). About 1,780 ps of logic ran from its source
queue registers to the bank port. We then moved the mapping into the core's decode stage,
kept one-hot bank selects in the source buffers, replaced the search and index multiplexers by
prefix-OR round-robin picks and one-hot AND-OR multiplexers, and cut the hart buffers to two
presented positions.

.. list-table:: Crossbar after the request-path change, ``make synth BLOCK=tri_tilexbar``
   :header-rows: 1

   * - Attempt
     - Cells
     - Setup WC
     - Worst path
   * - 1: registered mapping, one-hot arbitration
     - 84,883
     - 691.8
     - ``s_net_req[284]`` (input, 600 ps) to ``m_bank_req[125]`` at 1708.2 ps
   * - 2: each hart's position picked per bank before the multiplexer
     - 88,945
     - 783.0
     - ``s_net_req[1045]`` (input, 600 ps) to ``m_bank_req[332]`` at 1617.0 ps
   * - 3: bulk tiers in the arbiters, bulk class not multiplexed
     - 87,593
     - 794.0
     - ``s_net_req[284]`` (input, 600 ps) to ``m_bank_req[5]``
   * - 4: as 3, with eight-entry system node lane buffers
     - 98,509
     - 716.2
     - not read

The bulk tiers alone cost about six cells per arbiter (319 to 325 cells in
``make synth BLOCK=tri_xbar_bank_arb``, setup slack +1395.9 ps), but the first crossbar run
with them mapped to 91,337 cells (+749.3 ps). Driving the bulk class of a bulk grant as a
constant, since every bulk head is of the bulk class, brought it to 87,593. The lane buffers
then grew from four to eight entries to cover the seven-cycle credit loop of the system node
lanes, which added about 11,000 cells in the buffers and their multiplexers.
The worst path starts at the link ingress register in ``tri_net`` and runs through the source
compare of the remote hart's lane, its bank select, the round-robin pick and the one-hot
multiplexer, about 1,020 ps of logic in attempt 2 (1,110 ps in attempt 1). Paths from the
crossbar's own registers are shorter. The worst register-to-register path runs from a link
ingress head pointer into a hart buffer (slack 1932.2). These path figures are those of
attempt 2, which shortened the path but mapped to more cells than attempt 1, with 6,738
flip-flops and 13,133 buffers that the mapping inserted for fanout. We find the remaining
cells mostly in the eight bank multiplexers of 24 candidates each. Attempt 4 is the committed
RTL. After four attempts the crossbar stays above its 60,000-cell budget, at 98,509 cells,
and the fewest cells were those of attempt 1 (84,883).

Tile (``tri_tile``)
~~~~~~~~~~~~~~~~~~~

The path table below is from the run before the request-path change. Inside the tile the same
path is timed from register to register, and it failed by a wide margin. That run used an earlier revision of the crossbar, and its arrival times have no latency
on the registers. Setup fails at 609 register inputs in each of the eight banks, at 832 RAM input pins and
at the eight ``ecc_inject_done`` outputs.

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Arrival (ps)
     - Slack (ps)
   * - ``region_cfg[4]`` (input)
     - ``ecc_inject_done[6]`` (output)
     - 3854.7
     - -1454.7
   * - ``region_cfg[4]`` (input)
     - ``gen_bank[6].u_bank/u_ram/u_high`` (RAM)
     - 4079.5
     - -1129.5
   * - ``gen_core[3].u_core/m_data_req_addr[16]``
     - ``gen_bank[1].u_bank/u_wfifo/data_reg[66]``
     - 3741.6
     - -760.8
   * - ``gen_core[3].u_core/m_data_req_addr[16]``
     - ``gen_bank[6].u_bank/u_ram/u_high`` (data input)
     - 3621.9
     - -671.9
   * - ``gen_bank[4].u_bank/u_ram/u_high`` (RAM)
     - ``gen_core[0].u_core/m_data_req_wdata[30]``
     - 1840.2
     - 1151.3

The worst path ran from the region configuration through the mapper of source 3, the arbiter
of bank 6, and in the bank through the reservation table (the SC check) and the write decision
to ``ecc_inject_done``. A core's registered request address reaches a bank's write FIFO and
RAM through the mapper and arbiter in the same cycle. The response side (RAM to core) meets
with 1151 ps to spare. The request-path change removes each piece of the failing path: the
mapping now ends in the core's decode register, the SC lookup no longer steers the port, and
``ecc_inject_done`` is registered.

After the request-path change the tile was synthesized three times, each with
the flow's ``VERILOG_TOP_PARAMS="ENABLE_VECTOR 0"`` from a clean copy of the committed RTL
(now ``make synth BLOCK=tri_tile BLOCK_PARAMS="ENABLE_VECTOR 0"``). The tile leaves out its
four ``tri_vec`` instances, because a tile with them is too large for one synthesis run on our
build machines, so the tile has not been synthesized as it is built by default. Hold at BC is -0.9 ps in each run, before the clock tree and the flow's hold
repair.

.. list-table:: Tile runs after the request-path change, ``make synth BLOCK=tri_tile``
   :header-rows: 1

   * - Run
     - Cells (17 RAMs)
     - Area (um\ :sup:`2`)
     - Setup WC
     - Setup BC
     - Worst path
   * - 1: before the second crossbar attempt and the two bank write-path changes
     - 359,875
     - 101,113
     - 173.0
     - 1429.1
     - ``u_icache/u_refill.fill_slot`` through the slot's line address and the set
       multiplexers to ``u_icache/u_tags/plru_reg``
   * - 2: fill victim chosen from the set state copied at the last beat
     - 373,487
     - 102,632
     - 188.3
     - 1346.1
     - ``u_icache/u_refill.fill_slot`` through a fill response to core 0, its fetch unit's next
       request, the cache lookup and the hit's pseudo-LRU update to
       ``u_icache/u_tags/plru_reg[108]``, arriving at 2934.0 ps
   * - 3: pseudo-LRU touch of a hit deferred by one cycle
     - 373,421
     - 102,655
     - 553.5
     - 1337.6
     - ``u_icache/u_refill.fill_slot`` through the same fill response, next request and lookup
       into the demand slot's line address ``u_icache/u_refill.slot_line[16]``, arriving at
       2557.2 ps

In runs 1 and 2 the 30 worst endpoints are all pseudo-LRU bits of the cache. Run 2 removed
the slot multiplexer and the set multiplexers from the fill, but the path then found a second
route into the same bits: a fill answers a waiting core, the core's fetch unit presents its next
request in the same cycle, as the fetch port allows, and the cache looks it up and marks the
hit way. Run 3 registers the hit and marks the way in the next cycle (``icache.rst``), so the
lookup ends at a register instead of the 192 pseudo-LRU bits. The tile then meets setup at WC
with 553.5 ps, above the 300 ps budget, and its worst path is still the fill response through
a core's fetch unit into the next lookup, now ending at the demand slot's line address. The
worst path into a RAM (the cache data array) keeps 643.3 ps. This is the third attempt at the
tile clock. The first two left the cache at 173.0 and 188.3 ps.

The path groups below are from ``make paths BLOCK=tri_tile`` on the netlist of run 3. A
group's worst path may start at a tile input, which has 600 ps of input delay. The arrival at
the bank port is the latest arrival at any driver of the crossbar's bank request nets.

.. list-table:: Path groups of the tile, run 3, ``make paths BLOCK=tri_tile`` at WC
   :header-rows: 1

   * - Group
     - Worst path
     - Arrival (ps)
     - Slack (ps)
   * - crossbar to the bank port
     - ``s_net_req[284]`` (network ingress input) through the crossbar to bank 7's port, then
       into its write FIFO ``u_wfifo/data_reg[6]``
     - 1668.5 at the port, 2487.0 at the register
     - 634.5
   * - crossbar registers through the bank port
     - ``gen_core[2].u_core/e_valid`` through the crossbar and bank 6's port into its write
       FIFO
     - 2112.6
     - 1008.9
   * - bank port to the RAM pins
     - ``s_net_req[491]`` through bank 0's port (1663.4 ps on this path) to
       ``gen_bank[0].u_bank/u_ram/u_high``
     - 2218.6
     - 861.4
   * - core decode path
     - ``gen_core[2].u_core/u_fetch/fd_instr[16]`` through the register read, the bypass, the
       address add (1218.0 ps at the mapper inputs) and the data PMP check to ``e_mem_req``
     - 2105.4
     - 1006.3
   * - instruction cache
     - the worst path of run 3 above
     - 2557.2
     - 553.5

The crossbar takes 1,069 ps from the network ingress input to the bank port, about 70 ps over
its budget of about 1,000 ps, and the bank takes 555 ps from its port to the RAM pins, within
its budget of about 600 ps. In the cluster the ingress input comes from a register of
``tri_net``, and both paths keep more than 630 ps of slack in this netlist. From the
crossbar's own registers and the cores' request registers the worst path through a bank port
keeps 1008.9 ps. The core's decode path through the mapper and the PMP keeps 1006.3 ps of
slack, so the carry-save compares named as the fallback for this path are not needed. In run 2
the same groups had 592.2, 1043.5, 816.8 and 858.2 ps.

Gate-level simulation
---------------------

``make xstart BLOCK=<top>`` starts the routed netlist of a block from X in Icarus. The
testbench is written by ``dv/gate/xstart.py`` from the ports of the netlist. Every input but
``clk`` and ``rst_n`` is X during the eight reset cycles, as the neighbouring blocks start
from X as well, and 0 afterwards, so only the reset can make the control outputs known. The
control outputs are those whose names contain ``valid``, ``ready``, ``credit``, ``irq``,
``drained``, ``enable``, ``inject``, ``corrected``, ``uncorrectable``, ``pulse``,
``region_cfg``, ``boot_addr`` or ``mtime``. Each is checked in every one of the 32 cycles after
reset, 1 ns after the falling edge at which the inputs change, and one X or Z bit fails the
run. Payload outputs (data, addresses, tags) are not checked, because they may stay unknown
until a transfer loads them. ``XSTART_NETLIST`` names
another netlist, for example the synthesized one.

.. list-table:: X start, ``make xstart BLOCK=<top>``
   :header-rows: 1

   * - Block and netlist
     - Control outputs
     - Result
   * - ``tri_bank``, synthesized netlist of the second layout run (``1_2_yosys.v``)
     - ``s_req_ready``, ``m_rsp_valid``, ``ecc_inject_done``, ``ecc_corrected``,
       ``ecc_uncorrectable``
     - pass
   * - ``tri_bank``, routed netlist (``6_final.v``) of the layout above
     - the same five
     - pass
   * - ``tri_sync``, routed netlist (``6_final.v``) of the layout above
     - ``event_pulse``, ``irq_software``, ``irq_timer``, ``mtime``
     - pass
   * - ``tri_axi``, routed netlist (``6_final.v``) of the layout above
     - the 18 valid and ready outputs of its AXI, DMA, refill and host ports
     - pass
   * - ``tri_sync`` and ``tri_axi``, routed netlists of their second layouts
     - the same 4 and 18
     - pass
   * - ``tri_axi``, routed netlist of its third layout
     - the same 18
     - pass
   * - ``tri_sysnode_regbus``, routed netlists of both layouts
     - ``m_host_rsp_valid``, ``m_reg_ctrl_valid``, ``m_reg_dma_valid``,
       ``m_reg_sync_valid``, ``s_host_req_ready``, ``m_sysreg_rsp_valid``,
       ``s_sysreg_req_ready``
     - pass
   * - ``tri_sysnode_host``, routed netlists of all three layouts
     - ``m_reg_req_valid``, ``s_dma_quad_ready``, ``s_host_req_ready``, ``m_sys_req_valid``
     - pass
   * - ``tri_sysnode_hostrsp``, routed netlists of both layouts
     - ``s_host_rsp_valid``, ``bank_drained``
     - pass
   * - ``tri_ctrl`` at ``PERF_HARTS`` 8, routed netlist
     - ``irq_host_err``, ``boot_addr``, ``ecc_inject_arm``, ``ecc_inject_mask``,
       ``fetch_enable``, ``region_cfg``
     - pass
   * - ``tri_vec_perm``, routed netlist
     - ``m_rd_valid``, ``m_scalar_valid``, ``m_wr_valid``, ``s_ready``
     - pass
   * - ``tri_vec_regfile`` at ``WIDTH`` 64, routed netlist, every output
       (``XSTART_OUTPUTS=.``)
     - ``rd_data``, ``v0``, ``state``
     - pass
   * - ``tri_net_rsp_link``, routed netlist, also with
       ``XSTART_OUTPUTS='valid|release|count|overflow'``
     - ``m_lane_valid``, and with the pattern also ``bulk_release``, ``scalar_count``,
       ``bulk_count``, ``scalar_overflow``, ``bulk_overflow``
     - pass
   * - ``tri_net_rsp_link``, routed netlist of its second layout
     - ``m_lane_valid``
     - pass
   * - ``tri_net_req_link``, routed netlist
     - ``egress_credit_count``, ``ingress_credit_count``, ``m_lane_valid``
     - pass
   * - ``tri_net_reg_link``, routed netlist
     - ``m_req_valid``, ``m_rsp_valid``, ``s_req_ready``
     - pass
   * - ``tri_net_sys_port``, routed netlist
     - ``m_credit``, ``m_quad_valid``, ``m_rsp_valid``
     - pass
   * - ``tri_vec_alu_seq`` and ``tri_vec_md_seq``, routed netlists
     - ``done_valid``, ``s_ready``, ``wr_valid`` of each
     - pass
   * - ``tri_core``, routed netlist
     - ``buserr_valid``, ``m_data_req_valid``, ``m_fetch_req_valid``, ``m_vec_probe_valid``,
       ``m_vec_req_valid``
     - pass

The first version of the testbench sampled the outputs at the falling edge itself, in the same
time step as the input change. It failed the routed ``tri_axi`` on ``s_dma_ar_ready``, which
the arbiter drives from the inputs without a register, in the first cycle, because the sample
came before the new inputs had propagated. The three other netlists of that time pass with either sampling
and were run again with the current one. With ``rst_n`` held high from the start, the first
version on the synthesized bank netlist failed with eight unknown samples, all five outputs
in the first cycle and three in the second, so the check sees state that only the reset
defines. The idle inputs make every output known from
the third cycle on, which is why the check starts in the first cycle after reset.

The routed bank passes as well, with the flow's hold buffers and resized cells in place.
Icarus does not support three ``ifnone`` timing paths of the flip-flop models and warns about
them. The simulation has no delays, so they do not change the result. The routed netlist of
``tri_sync`` passes with its four control outputs ``event_pulse``, ``irq_software``,
``irq_timer`` and ``mtime``, although its layout misses hold, and so does the routed
``tri_axi``. The routed netlists of the second layouts of both, that of the third of
``tri_axi``, and those of the three system node units, pass as well, and so do those of ``tri_ctrl`` at ``PERF_HARTS`` 8 and
``tri_vec_perm``. The register file has no control output, since its outputs are the
contents of its registers, so ``make xstart`` names every output for it with
``XSTART_OUTPUTS=.``, and all of them are known after reset, because every register is
reset. The routed netlists of the four network units, of the two vector sequencers and of
``tri_core`` pass too. No other routed netlist has been started from X.

Top-level test with netlists
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-top`` runs one short case of the cluster testbench with part of the cluster
replaced by a netlist, outside CI. ``dv/gate/flatten.py`` flattens the named netlist module
together with its submodules from the same file through Yosys. Each standard cell is
replaced by its function from the ASAP7 RVT Liberty files at TT, and the RAM macros stay as
the models in ``rtl/sim``. ``dv/gate/gate_top.py`` then writes the file list, Verilator builds
``tb_cluster`` in ``build/gate-top``, and the case runs as in ``make test-top``, including its
commit comparison with Spike. The target fails when a step fails or the case does not print
PASS.

.. list-table:: Variables of ``make gate-top``
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``GATE_NETLIST``
     - none
     - netlist file
   * - ``GATE_MODULE``
     - none
     - module of the netlist to flatten, in single quotes when it is an escaped name of a
       hierarchical netlist such as ``'tri_tile$tri_cluster.gen_tile[0].u_tile'``
   * - ``GATE_REPLACES``
     - none
     - an RTL module, whose every instance takes the netlist, or an instance path below
       ``tri_cluster`` such as ``gen_tile[0].u_tile.gen_bank[0].u_bank``, which alone takes it
   * - ``GATE_PARAMS``
     - empty
     - parameter values the netlist was synthesized with where they differ from the RTL
       defaults, for example ``TILE_ID=2``
   * - ``GATE_CASE``
     - ``smoke``
     - top-level case of ``dv/top.mk``, or several separated by spaces, which run one after
       another on the same build
   * - ``GATE_SPIKE``
     - 1
     - 0 leaves out the commit comparison with Spike
   * - ``GATE_JOBS``
     - ``nproc``
     - jobs of the Verilator build

The flow adds these checks and rules to those of the testbench:

- Before the build, each flip-flop cell the netlist uses is simulated in Icarus against a
  model written from its Liberty ``ff`` group, on random data, clock, clear and preset. A
  latch or state-table cell, or a cell without a function, stops the run. Tap, filler and
  decap cells are dropped.
- The netlist module declares the parameters of the RTL module it replaces and stops the
  simulation at time zero if an instance gives a value other than the one the netlist was
  synthesized with (the RTL default unless ``GATE_PARAMS`` says otherwise).
- Given a module name, the RTL of that module and of the modules only it instantiates leaves
  the build, and so do the bound checkers and monitors of those modules. For ``tri_bank``
  these are five bind statements on ``tri_bank``, ``tri_bank_resv`` and ``tri_bank_wfifo``.
- Given a path, the parents on the path get generated copies in which a generate ``if`` on the
  loop indexes selects the netlist, named ``tri_gate_netlist``, for the one instance. The
  other instances keep their RTL and their checkers.
- When the netlist replaces ``tri_vec``, by module or by path, ``dv/gate/gate_top.py`` hands
  the harts of those vector units to the comparison with Spike (``--vector-netlist`` of
  ``dv/tb/tri_spike.py``). Their commits are compared as usual but their vector register
  writes are not, and the case log and the output of the target carry one line per such hart
  and case that says so. A vector write log found for such a hart fails the case.
- When the netlist replaces ``tri_core``, the harts of those cores go to the comparison as
  ``--core-netlist``. The netlist has no commit monitor, so their commits and vector
  register writes are not compared, and the expectation file of the case checks their
  results. The other harts are compared as usual, each such hart gets one line in the case
  log and the output of the target, and a commit log found for such a hart fails the case.
- The case runs with ``+verilator+rand+reset+2``, so the netlist's flops start from random
  values rather than zero.
- The build carries no coverage and does not use ccache. ``dv/gate/measure.py`` records its
  wall and CPU time and its peak memory, both summed over all processes of the build (sampled
  once a second) and for the largest process, which is Verilator itself.

We ran the smoke case with the two netlists of the ``tri_bank`` layout above, in both modes,
with ``GATE_JOBS=3`` on the shared eight-core machine. The netlists come from the revision
just before the bank's unused ``BANK_ID`` parameter was removed. That removal is the only
change in ``rtl/mem``, ``rtl/lib`` and ``rtl/include`` since, so their ports and logic are
those of the current ``tri_bank``. Both flatten to the same 13,653 gates (6,671 AND, 3,554
OR, 2,818 NOT and 608 flip-flops) and two RAMs. The routed netlist has 5,108 cells, 111 more
than the synthesized one. They come from the clock tree, hold buffers and resizing, and the
buffers vanish in flattening. The smoke program on hart 0 writes and reads 64 consecutive
words, which span all 32 banks twice, and stores bytes and halfwords into bank 0, so the
single replaced bank also serves reads, full writes and read-modify-writes.

.. list-table:: Gate-level smoke case, ``make gate-top GATE_JOBS=3``
   :header-rows: 1

   * - Netlist and ``GATE_REPLACES``
     - Build wall / CPU time
     - Peak memory, all processes / Verilator
     - Generated C++
     - Result
   * - routed ``6_final.v``, ``tri_bank`` (all 32 banks)
     - 17.3 / 32.6 min
     - 8.51 / 3.31 GB
     - 268.8 MB in 293 files
     - PASS, 2,475 cycles, 65 words checked, 889 commits match Spike
   * - synthesized ``1_2_yosys.v``, ``gen_tile[0].u_tile.gen_bank[0].u_bank``
     - 13.4 / 24.4 min
     - 6.40 / 2.02 GB
     - 231.5 MB in 208 files
     - PASS, the same

Times depend on the load of the machine. A first run of each build, with the same netlists
and an earlier wording of one error message, took 12.9 and 10.9 minutes (25.4 and 21.3
CPU-minutes) with the same memory. The simulation itself took 4 to 11 seconds in these runs.

Netlists of the DMA and the network
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The DMA's macro wrapper and the network are the parts whose synthesis mismatches a tile
netlist would leave unseen (design review, row 43). Both were run with their modules from the
netlist of the first cluster run (First attempt), which is hierarchical, so
``dv/gate/flatten.py`` clears the kept-module marks of the netlist before flattening the
module and its submodules. The DMA's RTL was unchanged since that run, and ``tri_net`` had
since gained its ``TILES`` parameter, whose default is the size of that run, so the case also
ran the RTL of its time around a netlist of the earlier source. Both have changed since these
runs (the DMA's lane registers and quad FIFO in commit 96c0027, the network's aged lane pick
in 54c11d9 and its system node ports in 56f24d7), and neither netlist was synthesized and run
again. The builds used two jobs
(``GATE_JOBS=2``) beside a layout on six threads.

.. list-table:: Gate-level cases with the DMA and network netlists of the first cluster run, ``make gate-top GATE_NETLIST=<cluster 1_2_yosys.v> GATE_JOBS=2``
   :header-rows: 1

   * - ``GATE_MODULE`` and ``GATE_REPLACES``, case
     - Netlist
     - Build wall / CPU time
     - Peak memory, all processes / Verilator
     - Generated C++
     - Result
   * - ``tri_dma``, ``GATE_CASE=dma_mixed``
     - 66,329 cells and 8 register-file macros, 147,566 gates after flattening (7,260
       flip-flops)
     - 18.9 / 28.7 min
     - 7.12 / 3.00 GB
     - 254.3 MB in 231 files
     - PASS: the case's DMA transfers with the 16 harts running, 1,067 words and 601
       external words checked against the model, worst scalar load or AMO 8 cycles
   * - ``tri_net``, ``GATE_CASE=amo_add``
     - 220,829 cells, 621,944 gates after flattening (20,468 flip-flops)
     - 26.4 / 37.4 min
     - 13.18 / 7.87 GB
     - 344.5 MB in 289 files
     - PASS: 16 harts x 64 atomic increments of one word across the tiles, the word checked
       against the model

The network run gives a second point for the tile estimate below. Verilator took 5.85 GB
more than in the run with one bank netlist for the 220,829 cells of the network. Scaled
linearly to the 1.57 million cells of a tile in the first cluster netlist, that is about 42 GB for
Verilator alone, well above the estimate from the bank netlists and above the 23 GB of the
build machine.

Routed netlist of the host path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The routed netlist of ``tri_sysnode_host`` from its layout on commit 4893032 (Layouts) replaced
its RTL in two cases. Its RTL is unchanged since that commit. The netlist has one flip-flop
cell type (``DFFHQx4_ASAP7_75t_R``) and 63 cell types in all. ``dma_mixed`` runs the DMA's
transfers through the netlist's lane registers and credits, and ``dma_hammer`` adds the host
traffic of the AXI slave to them. Neither case is compared with Spike, as in the RTL runs.
Each build used two jobs pinned to two CPUs
(``GATE_JOBS=2``) beside the cluster synthesis and a CI run.

.. list-table:: Routed ``tri_sysnode_host`` in the cluster, ``make gate-top GATE_NETLIST=<6_final.v of make pnr BLOCK=tri_sysnode_host> GATE_MODULE=tri_sysnode_host GATE_REPLACES=tri_sysnode_host GATE_JOBS=2``
   :header-rows: 1

   * - ``GATE_CASE``
     - Build wall / CPU time
     - Peak memory, all processes / Verilator
     - Result
   * - ``dma_mixed``
     - 8.6 / 13.2 min
     - 6.30 / 2.60 GB
     - PASS: the case's expectation file met, 101 and 82 read quads on the two channels,
       worst scalar load or AMO 5 cycles (bound 40)
   * - ``dma_hammer``
     - 8.1 / 12.3 min
     - 6.30 / 2.60 GB
     - PASS: 606 scratchpad words and 600 external words checked against the model with no
       mismatch, 68 rounds of host traffic, worst scalar load or AMO 32 cycles (bound 40)

Netlists of the tile's units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We synthesized ``tri_core``, ``tri_icache``, ``tri_tilexbar`` (at its default of four tiles)
and ``tri_vlsu`` on their own with ``make synth BLOCK=<unit> FLOW_CORES=2`` on commit c959c27,
and ran each netlist (``1_2_yosys.v``) in place of one instance of tile 0, given by its path.
The RTL and the testbench of these four runs are those of c959c27 (the ``tri_core`` row
gives its later run on the testbench of d6a954d, below), with ``dv/gate/gate.mk`` of
commit cb6e719, which runs all the cases named in ``GATE_CASE`` on the one build. The builds
used two jobs (``GATE_JOBS=2``) beside a layout on six threads and other Verilator builds, so
their times vary with the load more than with the netlist.

The ``tri_core`` netlist ran again later with the same RTL, since the comparison now takes
the other harts when one core is a netlist, with the testbench of commit d6a954d, which brought
that change, ``GATE_SPIKE=1`` and two jobs beside a layout on six threads. The first run,
with ``GATE_SPIKE=0`` and the cases ``smoke hammer``, passed both with the same cycles and
words. ``tri_vec`` was synthesized the same way later, on commit 7915068, and its netlist ran in place
of the vector unit of hart 0. The RTL has not changed since that commit. The run in the table
below used the current testbench and four build jobs, pinned to six CPUs beside a layout and
other builds:

.. code-block:: text

   make gate-top GATE_NETLIST=<1_2_yosys.v of make synth BLOCK=tri_vec> GATE_MODULE=tri_vec \
     'GATE_REPLACES=gen_tile[0].u_tile.gen_core[0].g_vec.u_vec' \
     GATE_CASE="vmem_smoke vec_mem" GATE_SPIKE=1 GATE_JOBS=4

Commit b72107d leaves the kernel trace monitors (``tri_kernel_trace_mon``) out of every
gate-level build, because they read the tag, scoreboard and multiply-add signals inside each
vector unit, and Verilator resolves those references even for a monitor that its generate
condition would drop. The first build, without that change, stopped on them. A gate-level run given ``+kernel_trace`` fails.

.. list-table:: Synthesized units, ``make synth BLOCK=<unit> FLOW_CORES=2`` on commit c959c27 (``tri_vec`` on 7915068)
   :header-rows: 1

   * - Unit
     - Cells
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Wall time
     - Gates after flattening in ``make gate-top``
   * - ``tri_core``
     - 56,947
     - 916.4 / 1384.7
     - 13.4 / 7.3
     - 5.7 min
     - 150,522 (5,112 flip-flops)
   * - ``tri_icache``
     - 50,291 and 1 RAM
     - 1349.0 / 1586.4
     - 26.2 / -0.9
     - 3.0 min
     - 101,880 (6,487 flip-flops) and the RAM model
   * - ``tri_tilexbar``
     - 98,509
     - 716.2 / 1287.6
     - 14.5 / 6.7
     - 10.2 min
     - 187,978 (8,722 flip-flops)
   * - ``tri_vlsu``
     - 51,754
     - 1201.1 / 1891.9
     - 31.6 / 23.2
     - 6.1 min
     - 121,995 (5,480 flip-flops)
   * - ``tri_vec``
     - 212,640
     - 949.2 / 1393.2
     - 54.7 / 23.2
     - 17.0 min
     - 564,977 (12,085 flip-flops)

``tri_icache`` (one cell fewer) and ``tri_tilexbar`` give the figures of the Results table. ``tri_core`` has
73 cells fewer and 107.3 ps less setup slack at WC than there, on the same path from a
decode-stage register to ``m_map_addr``, and ``tri_vlsu`` has 2,381 cells fewer and 36.3 ps
more slack. The RTL of both units has changed since their rows were measured (among others the hart
number as a port, commit fa19e83), and both keep more than the 300 ps budget. ``tri_vec`` has
1,467 cells more and 24.3 ps less setup slack at WC than in the Results table. Its worst
path runs from the input ``s_vlsu_wr_slot`` to the output ``s_vlsu_wr_grant``, and its worst
register-to-register path, from a funct6 register of the multiply-add sequencer into a
partial product register of the multiplier, has 986.3 ps of slack. The vector register file
is synthesized to flip-flops, so the netlist needs no RAM model.

.. list-table:: Units of tile 0 as netlists in the cluster, ``make gate-top GATE_NETLIST=<1_2_yosys.v of make synth BLOCK=<unit>> GATE_MODULE=<unit> GATE_REPLACES=<path> GATE_CASE=<cases> GATE_JOBS=2``
   :header-rows: 1

   * - Unit and ``GATE_REPLACES``
     - ``GATE_CASE``
     - Build wall / CPU time
     - Peak memory, all processes / Verilator
     - Result
   * - ``tri_core``, ``gen_tile[0].u_tile.gen_core[0].u_core`` (hart 0), run again later
       (above)
     - ``smoke hammer order waw``
     - 13.9 / 21.4 min
     - 7.13 / 2.90 GB
     - PASS all four. ``smoke``: 2,475 cycles, 65 words checked against the model.
       ``hammer``: 9,498 cycles, 81 words checked, 13 rounds of host traffic, worst scalar
       load or AMO of the other 15 harts 32 cycles (bound 40). ``order``: 19,453 cycles,
       1,024 words checked, harts 1 to 15 match Spike on 9,607 to 9,954 commits each.
       ``waw``: harts 5, 10 and 15 match Spike on 185 commits each. The commits of hart 0
       (889, 9,749 and 185) are not compared
   * - ``tri_icache``, ``gen_tile[0].u_tile.u_icache``
     - ``smoke hammer``
     - 12.1 / 16.2 min
     - 5.91 / 2.53 GB
     - PASS both. ``smoke``: 2,475 cycles, 65 words checked, 889 commits of hart 0 match
       Spike. ``hammer``: 9,498 cycles, 81 words checked, worst scalar load or AMO 32
       cycles (bound 40)
   * - ``tri_tilexbar``, ``gen_tile[0].u_tile.u_tilexbar``
     - ``hammer smoke amo_add``
     - 16.1 / 20.7 min
     - 7.12 / 3.24 GB
     - PASS all three. ``hammer``: 9,498 cycles, 81 words checked, worst scalar load or AMO 32
       cycles (bound 40). ``smoke``: 889 commits match Spike. ``amo_add``: 16 harts x 64
       atomic increments of one word, worst AMO 34 cycles (bound 40)
   * - ``tri_vlsu``, ``gen_tile[0].u_tile.gen_core[0].g_vec.u_vlsu`` (hart 0)
     - ``vmem_smoke vec_mem``
     - 10.5 / 15.0 min
     - 6.05 / 2.68 GB
     - PASS both. ``vmem_smoke``: 1,568 cycles, 297 commits of hart 0 match Spike, 13 of
       them vector instructions. ``vec_mem``: 45,689 cycles, 5,279 commits of each of the 16
       harts match Spike, 808 of them vector instructions
   * - ``tri_vec``, ``gen_tile[0].u_tile.gen_core[0].g_vec.u_vec`` (hart 0), ``GATE_JOBS=4``
     - ``vmem_smoke vec_mem``
     - 17.9 / 24.0 min
     - 10.07 / 5.94 GB
     - PASS both. ``vmem_smoke``: 1,568 cycles, 297 commits of hart 0 match Spike, 13 of
       them vector instructions, whose register writes are not compared. ``vec_mem``: 45,689
       cycles, 5,279 commits of each of the 16 harts match Spike, 808 of them vector
       instructions, and so do the vector register writes of harts 1 to 15

``vec_mem`` ran whole, in 45 s of simulation. The netlist given by a path carries none of
the unit's bound checkers and monitors, while the other instances of the unit keep theirs.
``dv/gate/gate_top.py`` leaves them out without a change, because the netlist module has a
name of its own. For ``tri_core`` this takes out the commit monitor, the core checkers and
the testbench's data-port monitor (``tri_core_mon``) of hart 0. The monitor reads the trace
signals inside the core, which the netlist does not have, so the commits of hart 0 are not
compared, ``smoke`` reports no core requests, and the latency of ``hammer`` and its bound of
40 cycles cover harts 1 to 15 only. The expectation files check the results of hart 0, and
in ``order`` and ``waw`` the commits of the other harts are compared with Spike. In the other runs the monitor sits at the RTL cores, so the bound is
checked for all 16 harts, including their accesses through the crossbar netlist. The
``smoke`` and ``hammer`` cases took 2,475 and 9,498 cycles with each of the three netlists.

The vector write log comes from ``tri_vec_commit_mon``, which is bound to ``tri_vec``. It
takes each dispatch from the unit's request port and reads the internal trace signals
(``trace_wr_valid``, ``trace_wr_reg``, ``trace_wr_value``, ``trace_wr_seq``,
``trace_done_valid`` and ``trace_done_seq``) to log one record per vector instruction, with
the final value of every vector register it wrote. The netlist has none of the trace
signals, so the monitor stays with the RTL units of harts 1 to 15. For hart 0 the comparison
leaves out these records, and with them the vector register values, the check that every
dispatched instruction finished and the monitor's own trace errors. The bound checkers of
``tri_vec`` and of its divider, multiplier, fixed-point and permutation units are absent for
hart 0 as well.

The commit log of hart 0 comes from ``tri_commit_mon`` on ``tri_core``, outside the vector
unit, and is compared in full. It holds the program counter, instruction word, privilege and
scalar register write of every commit, the vector instructions included. Among them are the
scalar results that the netlist returns to the core, 3 in ``vmem_smoke`` and 34 in
``vec_mem`` (33 ``vmv.x.s`` and one ``vcpop.m``). ``vmem_smoke`` checks its copy and its
loads itself. ``vec_mem`` ends with a ``vmv.x.s`` of every vector register and reads its data
area back with scalar loads, so element 0 of each final register and the final contents of
the area, which its vector stores wrote, reach the compared commits of hart 0. The run prints one line per case, for example
``gate-top: vec_mem, hart 0: vector register writes of 808 instructions not compared, vector
unit is a netlist``. The two cases took 1,568 and 45,689 cycles, as in the RTL, and
``vec_mem`` ran whole in 50 s, the comparison with Spike included.

``tri_bank`` was not run again.

Tile estimate
~~~~~~~~~~~~~

Verilator inlines the bank netlists into one flat model, as it would a tile netlist, so we
scale the difference between the two runs above, which is 31 bank netlists of 5,108 cells
(158,348 cells) in place of their RTL, linearly to a tile. A tile has about 1.44 million
cells (four cores of 57k, four vector units of 205k, four load-store units of 54k, an
instruction cache of 50k, a crossbar of 89k and eight banks of 5k), 9.1 times as many.

.. list-table:: Tile estimate from ``make gate-top`` (all banks against one bank)
   :header-rows: 1

   * - Figure
     - 31 bank netlists
     - Tile of 1.44 million cells
   * - Memory allocated by Verilator
     - 1.52 GB
     - 15.8 GB, of which 13.9 GB for the netlist
   * - Peak memory, all processes, three jobs
     - 2.11 GB
     - 21 to 26 GB
   * - Verilator CPU time
     - 2.1 min
     - about 23 min
   * - Build CPU time
     - 4.1 to 8.2 min
     - 1.0 to 1.7 h
   * - Generated C++
     - 37.3 MB
     - about 570 MB

The tile figures include the rest of the cluster in RTL, as measured in the run with one bank
netlist. The lower peak adds the 5.2 GB that the three compilers used in the run with all
banks to Verilator's 15.8 GB, and the upper one scales the whole peak with the design. The
estimate is more likely low than high. The difference also takes out 31 RTL banks, and
Verilator's memory on one flat module of about 3.8 million gates may grow faster than
linearly.

The whole cluster netlist has 6,347,118 cells (Full cluster), so it would need far more than
45 GB for Verilator alone. The test therefore falls back to one tile as a netlist with the
rest in RTL, with ``GATE_REPLACES=gen_tile[0].u_tile``, the tile's module of the cluster
netlist and ``GATE_SPIKE=0`` for the smoke case, whose hart 0 is in tile 0. A tile of the
first cluster run had about 1.57 million cells, and the tile module of the current one has
1,482,451, a little more than the estimate above. It does not fit a
23 GB machine at three build jobs either. With ``GATE_JOBS=1`` it would need about 17.5 GB,
which leaves too little on a machine that also runs layouts. The network run above scales to
about 42 GB for Verilator alone, so the tile may not fit at any job count. The cluster netlist
now has a tile module (Full cluster), and the fallback has not been run with it, because of
that estimate and because the build machine ran the layouts meanwhile.

We also tried a version of the flattening that keeps the netlist's modules apart, so that
Verilator could build a module once for all its instances. On a two-level netlist made from
the bank netlist, Verilator still generated evaluation code per instance (135.5 MB of C++ for
64 bank instances), and its hierarchical build compiled the blocks' contents again at the
top. The build was stopped before the C++ compile because the machine was paging, so the
version is not in this tree.

Not run
-------

- ``make synth BLOCK=tri_tile`` of the tile with its vector units on its own. The tile has been
  timed as a module of the cluster netlist (Full cluster), with the block's constraints at its
  ports.
- ``make pnr`` to a result of ``tri_icache`` and ``tri_vlsu`` (their first layouts were
  stopped for time in the detailed router), ``tri_dma`` and ``tri_tilexbar`` at two tiles, because only one
  layout or synthesis of the cluster runs at a time on the build machine (Layouts above).
  ``tri_net`` at two tiles was run twice and missed both times, at pin placement and at the
  hold repair after the clock tree (Blocks not laid out).
- The minimal build (vector units, SECDED and PMP removed) in any flow step.
- The short top-level test on the assembled netlist or on a tile netlist (``make gate-top``
  has run with the bank netlists, the DMA and network netlists of the first cluster run, the
  routed ``tri_sysnode_host`` and the synthesized core, instruction cache, crossbar and
  vector load-store unit of tile 0, and the synthesized ``tri_vec`` of hart 0 without the
  comparison of its vector register writes), and
  the X start of any routed netlist but those of ``tri_bank``, ``tri_sync``, ``tri_axi``,
  the three system node units, ``tri_ctrl`` at ``PERF_HARTS`` 8, ``tri_vec_perm``,
  ``tri_vec_regfile``, the two vector sequencers, the four network units and ``tri_core``. The X start of the cluster netlist in Icarus was not tried,
  because its 6.3 million cells would not fit beside the flow's jobs.
- KLayout DRC or LVS of the GDS. The only DRC figure is the detailed router's.
- A check that the top-level clock tree brings the clock to neighbouring blocks within the
  skew that the port delays allow (40 ps less a flip-flop's hold time), which needs a chip-level
  clock tree.
