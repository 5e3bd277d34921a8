Implementation
==============

We take each block through the OpenROAD flow on ASAP7 on its own, with one clock ``clk`` at
3.0 ns (333 MHz). Every block is run with the same ``syn/config.mk`` and
``syn/constraint.sdc``. ``BLOCK`` names the top module and ``BLOCK_F`` its file list
(``rtl/tri_cluster.f`` by default), so a unit and a tile see the same settings. The RAM wrappers
in ``rtl/lib`` instantiate the ``fakeram7_2048x39`` and ``fakeram7_256x256`` macros and the
DMA's two-port ``fakeregfile_64x64``, which synthesis reads as black boxes from their Liberty
and LEF views. The simulation models under ``rtl/sim`` are never read by the flow.

Blocks of up to 40,000 cells are laid out whole. Larger blocks are laid out by their units,
each below about 60,000 cells, because 60,000 cells take about 18 GB to route on ASAP7 and the
build machine has 23 GB. A unit above that size with no smaller parts is laid out at a reduced
size (Settings). The tile and the cluster are synthesized and timed whole but not laid out.
``make synth`` without ``BLOCK`` synthesizes and times the full cluster, and ``make pnr``
without ``BLOCK`` lays out every block of ``syn/blocks.txt``, which covers every unit of the
cluster (Layout list).

Flow
----

``syn/flow.mk`` provides the targets. Every target but ``make synth-modules`` and
``make pnr-results`` needs ``FLOW_HOME`` to point to the flow (the folder holding its
``Makefile``).

.. list-table:: Flow targets
   :header-rows: 1

   * - Command
     - What it runs
     - Fails when
   * - ``make synth``
     - ``make synth BLOCK=tri_cluster``, the full-size design
     - as below
   * - ``make synth BLOCK=<top>``
     - the flow's Yosys synthesis, then ``syn/timing.tcl`` on the netlist at both corners, or at
       the one named by ``TIMING_CORNER``
     - a flow step fails, or the worst setup slack is negative at a timed corner
   * - ``make synth-timing BLOCK=<top>``
     - ``syn/timing.tcl`` again on the netlist of the last ``make synth`` of the block
     - no synthesized netlist, or a negative setup slack at a timed corner
   * - ``make synth-modules BLOCK=<top>``
     - cells and area of each module of the last ``make synth`` with its submodules, and its
       number of instances (``syn/module_stat.py``)
     - no synthesis report
   * - ``make module-timing BLOCK=<top> MODULE=<module>``
     - ``syn/timing.tcl`` on one module of that netlist, linked as the top with the block's
       constraints at its own ports (``timing_module.txt``)
     - no synthesized netlist, or no module of that name. A negative slack does not fail it
   * - ``make paths BLOCK=<top>``
     - ``syn/paths.tcl`` on that netlist, which prints the worst setup path at WC of each path
       group it defines for the block (core, cache, tile, cluster)
     - no synthesized netlist, a group that matches no object, or a group without a path
   * - ``make pnr``
     - ``make pnr`` of every block of ``syn/blocks.txt`` with its file list and parameters, one
       after another, each logged to ``build/pnr-log/<top>.log``, then ``syn/results.sh`` on
       all of them
     - any block fails, or lacks a met result in the closing check
   * - ``make pnr BLOCK=<top>``
     - the whole flow to ``finish`` (floorplan, placement, clock tree, routing, fill, GDS), then
       ``make pnr-check``
     - a flow step fails, or ``make pnr-check`` fails
   * - ``make pnr-resume BLOCK=<top>``
     - the last ``make pnr`` of the block from its last finished step, with the same source
       copy and ``BLOCK_PARAMS``, then ``make pnr-check``
     - as ``make pnr``
   * - ``make pnr-check BLOCK=<top>``
     - ``syn/timing.tcl`` on the routed design with extracted parasitics and propagated clocks,
       then ``syn/results.sh`` on its work folder
     - no routed design, a missing or unparsed report, a router violation count in the log
       that differs from the DRC report, an unrouted net, a router violation, or a negative
       setup or hold slack at either corner
   * - ``make pnr-results``
     - ``syn/results.sh`` on every folder under ``build/pnr``, one line per block with its
       parameters, cells, macros, area, slack at both corners, unrouted nets, router
       violations and result
     - as ``make pnr-check``, for any block
   * - ``make xstart BLOCK=<top>``
     - the routed netlist started from X in Icarus (Gate-level simulation)
     - a checked output is X or Z in one of the 32 cycles after reset, no netlist, an unparsed
       port declaration or no output to check
   * - ``make gate-top GATE_NETLIST=... GATE_MODULE=... GATE_REPLACES=...``
     - top-level cases with part of the cluster replaced by a netlist (Gate-level simulation)
     - a step fails, or a case does not print PASS
   * - ``make gate-debug GATE_NETLIST=...``
     - the debug case ``dbg_gate`` with the core of hart 0 replaced by a ``tri_core`` netlist,
       then the comparison of its halts with Spike (Gate-level simulation)
     - as ``make gate-top``, or a halt or step differs from Spike

.. list-table:: Flow variables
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
   * - ``BLOCK_PARAMS``
     - empty
     - parameters of the top module as name and value pairs (``"PERF_HARTS 8"``), recorded in
       ``src/revision.txt`` and printed by ``syn/results.sh``
   * - ``FLOW_CORES``
     - the machine's CPUs (``nproc``)
     - threads given to OpenROAD
   * - ``TIMING_FROM``
     - empty
     - register name patterns whose worst path is reported as well, for example
       ``"p2_old_reg* p2_operand_reg*"`` for the AMO operands of the bank
   * - ``TIMING_CORNER``
     - empty (both)
     - ``WC`` or ``BC`` reads and times that corner only, with the summary and log named
       ``timing_<stage>_<corner>``. The full cluster needs it, because OpenROAD timing its
       netlist at both corners outgrew the 23 GB build machine
   * - ``TIMING_REG2REG``
     - 1
     - 0 leaves the worst register-to-register path out of the log, which then says so.
       OpenROAD was killed for memory while collecting every register pin of the cluster for
       that report
   * - ``TIMING_SDC``
     - empty
     - constraints that ``make pnr-check`` reads over those of the routed design, such as the
       current ``syn/constraint.sdc`` after a layout made with earlier ones

Every run first copies ``rtl/`` and ``syn/`` into ``src/`` of its work folder
(``build/syn/<top>/`` or ``build/pnr/<top>/``) and writes the time, the git revision, the
changed files under ``rtl`` and ``syn`` and the parameters to ``src/revision.txt``. The flow
reads only that copy, so RTL edits made during a run do not reach it. A new run of a block
deletes its folder first. The flow runs with a short ``TMPDIR``, because the ABC step of Yosys
can hang under a long one.

The reports are under ``reports/asap7/<top>/base/`` of the work folder. ``synth_stat.txt`` gives
cells and area after synthesis by cell type, and ``synth_shared_modules.txt`` the module copies
found and kept (tile and cluster). ``timing_synth.txt`` and ``timing_final.txt`` give the worst
and total negative slack for setup and hold at each corner, the cells, macros and area, and after
routing the die and the unrouted nets (``timing_synth_WC.txt`` for one corner,
``timing_module.txt`` for one module). ``5_route_drc.rpt`` lists the violations left by the
detailed router. The log of the timing step (``logs/asap7/<top>/base/timing_synth.log`` or
``timing_final.log``) holds the worst setup path at WC, the worst register-to-register path, the
30 worst endpoints, the worst hold path and endpoints at BC, and the worst paths out of and into
the RAM macros.

Settings
--------

.. list-table:: ``syn/config.mk``
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - the same frontend reads the RTL as in ``make elab``
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - the coarse Yosys pass leaves ABC out, and the flow maps with ABC afterwards
   * - ``ADDER_MAP_FILE``
     - empty
     - the platform's Kogge-Stone adder map is left out on purpose
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - the two fakeram macros and ``fakeregfile_64x64``
     - a block without one of them leaves it unused
   * - ``CORNER``, ``CORNERS``
     - ``WC``, and ``WC BC``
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
   * - ``CORE_MARGIN``, ``PLACE_DENSITY``
     - 2, 0.60
     - the same for every block
   * - ``CORE_UTILIZATION``
     - 40 %
     - default for every block not named below
   * - ``DIE_AREA``, ``CORE_AREA`` for ``tri_rst_sync``, ``tri_port_gate`` and
       ``tri_xbar_core_map``
     - 24 x 24 um die, 2 um margin, instead of ``CORE_UTILIZATION``
     - at 40 % use these blocks of 6 to about 500 cells would get a core narrower than the
       power grid's straps and too short an edge for their pins
   * - ``CORE_UTILIZATION`` for ``tri_net``
     - 20 %
     - at two tiles the network has 6,122 pins, and at 40 % its die offers 4,924 pin
       positions (479 um of perimeter against the 588 um needed). 20 % gives about 677 um
   * - ``CORE_UTILIZATION`` for ``tri_net_sys_port``
     - 25 %
     - 962 cells of flip-flops behind 1,314 pins would leave about 4 % spare pin positions at
       40 %
   * - ``CORE_UTILIZATION`` for ``tri_dma_ctrl``
     - 11 %
     - 1,964 cells behind 1,606 pins would leave about 930 pin positions at 40 %, and 11 %
       gives about 1,780
   * - ``CORE_UTILIZATION`` for ``tri_icache``
     - 30 %
     - the data RAM has its 525 pins on one 84 um edge, and the first layout at 40 % left
       18,876 violations after the router's first pass (Blocks not laid out)
   * - ``CORE_UTILIZATION`` for ``tri_vlsu`` and ``tri_tilexbar``
     - 30 %
     - the first tri_vlsu layout at 40 % left 99 violations after fifteen passes of the
       router, and the two-tile crossbar is wide multiplexers between ports on every side
   * - ``CORE_ASPECT_RATIO``
     - 1, and 2 for ``tri_bank``
     - the bank's two RAMs are 166.6 um tall and stand side by side
   * - ``HOLD_SLACK_MARGIN``
     - 50 ps
     - routed ``tri_sync`` and ``tri_axi`` missed hold at BC by up to 5.5 ps that the repair
       before detailed routing saw as met, and with 20 ps ``tri_axi`` still lost about 22 ps in
       detailed routing (Hold at registered outputs)
   * - ``HOLD_SLACK_MARGIN`` for ``tri_net_req_link``, ``tri_net_reg_link``,
       ``tri_net_sys_port`` and ``tri_tile_dbg``
     - 20 ps
     - nearly every path of these units starts or ends at a port, and repairing all of them to
       50 ps needs more buffers than the repair may add (``RSZ-0060``), although the request
       and register links had reached +35.3 and +31.9 ps on every endpoint. ``tri_tile_dbg``
       stopped there at +20.4 ps on its fetch data outputs, with 614 buffers on 486 endpoints
       that had +15.5 ps or more after the clock tree. The routed result is still checked
       against zero at both corners
   * - ``SYNTH_MEMORY_MAX_BITS``
     - 8192, every block
     - the 128 event counters of ``tri_ctrl`` are one array of 8192 bits to Yosys. Every
       counter can step in the same cycle, so they are flip-flops by design and the flow's
       limit of 4096 bits is raised to let them pass
   * - ``SYNTH_HIERARCHICAL``
     - 1 for ``tri_tile`` and ``tri_cluster``
     - flattened before mapping, a tile is one ABC netlist of several hundred thousand gates and
       takes far too long to map, so the larger modules stay levels and ABC maps them one at a
       time (Full cluster)
   * - ``SYNTH_CANONICALIZE_TCL``
     - ``syn/share_modules.tcl`` for ``tri_tile`` and ``tri_cluster``
     - merges identical module copies before synthesis, so each distinct module is mapped once
   * - ``SYNTH_FLATTEN_MODULES``
     - ``tri_dma`` for ``tri_cluster``
     - the DMA channel's path from the descriptor unit through the 2D mapper into the staging
       unit crosses three levels. Mapped level by level it kept 216.8 ps in the cluster, and
       mapped flat 1164.4 ps, so ``tri_dma`` is one level with its channels flattened into it

Reduced sizes for layout
~~~~~~~~~~~~~~~~~~~~~~~~

Four blocks above the unit limit take a parameter that builds fewer copies of their repeated
part. The reduced size is used for synthesis and layout only, and the cluster builds every
block at full size.

.. list-table:: Reduced sizes, given by ``BLOCK_PARAMS``
   :header-rows: 1

   * - Block
     - Parameter
     - Full size
     - Layout size
     - What changes
   * - ``tri_vec_regfile``
     - ``WIDTH``
     - ``TRI_VLEN``
     - 64
     - fewer bit columns of every register, which are independent of each other
   * - ``tri_ctrl``
     - ``PERF_HARTS``
     - 16
     - 8
     - the event counters of harts 8 to 15 are not built, read as zero, ignore writes and
       leave their event inputs unused. Boot addresses, regions, error status and injection
       stay whole
   * - ``tri_tilexbar``
     - ``TILES``
     - 4
     - 2
     - a crossbar for two tiles, with the ports of two tiles' cores, vector units, banks and
       network links. Laid out at this size (Routed blocks)
   * - ``tri_net``
     - ``TILES``
     - 4
     - 2
     - a network for two tiles. Its layout missed twice, so the network is laid out by its
       units at the size the cluster uses instead

We checked ``tri_ctrl`` at ``PERF_HARTS`` 8 with ``make lint`` (Verilator ``-Wall`` and slang,
target ``lint-ctrl-reduced``) and with ``make unit-sysnode_reduced`` (``sysnode.rst``), which
passes its 20 cases. The change moved the line of mutant M24, and its equivalence proof passed
again with ``make mutants-equiv IDS=M24``. Three tiles were not tried for the crossbar or the
network. The network's links grow with the square of the tile count, and at three tiles it
would keep six of its twelve links, far above 60,000 cells.

Constraints
-----------

.. list-table:: ``syn/constraint.sdc``
   :header-rows: 1

   * - Constraint
     - Max
     - Min
     - Referred to
   * - clock ``clk``
     - period 3000 ps
     -
     - ideal before the clock tree, propagated after it
   * - input delay, every port but ``clk``
     - 600 ps
     - 40 ps
     - the clock at the reference register
   * - output delay, every port
     - 600 ps
     - -40 ps
     - the clock at the reference register

The maximum delays give a neighbouring block 20 % of the cycle on each side of a port. A block
therefore has 1800 ps from an input port to an output port and 2400 ps from an input port to a
register or from a register to an output port. ``constraint.sdc`` holds no timing exception.

The port delays are referred with ``-reference_pin`` to the clock pin of one flip-flop of the
block, its reference register, which is the first edge-triggered register clock pin by name.
On a chip the top-level clock tree
brings the clock to the registers of neighbouring blocks at about the same time, and that time
is each block's own tree latency, which changes with the corner (a two-level tree reaches its
registers after about 75 ps at BC and 165 ps at WC). Before the clock tree the reference
register sees the ideal clock, and after it the propagated clock of its leaf.

The minimum delays mean that a block's outputs change no earlier than 40 ps after the clock at
its reference register, and its inputs are taken to change no earlier than that. 40 ps covers
the hold time of this library's flip-flops (at most 23.5 ps at WC) with room for skew between two
leaves, and is about the clock-to-output time of the fastest flip-flop at BC (32.2 ps for
``DFFHQNx1``) plus an output buffer, so neither side needs many hold buffers.

Two units hold no register and no clock port: ``tri_port_gate`` and ``tri_xbar_core_map``. For
them ``clk`` is a virtual clock of the same period and the port delays refer to its ideal edge,
because no clock tree lies between the ports. Every path of these blocks runs from an input to an
output, so it has the 1800 ps of any such path. A block with a clock port but no register stops
the SDC with an error.

Earlier constraints
~~~~~~~~~~~~~~~~~~~

Before commit d3667d7 the SDC gave fixed minimum delays of 150 ps and -150 ps after the clock
port, for a neighbour with a 130 ps tree plus 20 ps, and ``syn/timing.tcl`` gave every register
130 ps of ideal latency before the clock tree. The fixed figure failed both ways:

- The first routed bank had used a minimum delay of 20 ps. Its registers saw the clock 96 ps
  late, every input bit got a chain of hold buffers, and a later bank revision ran out of
  buffers at -117 ps (``RSZ-0060``).
- The system node port's two-level tree reaches its registers after about 74 ps at BC and 148 to
  168 ps at WC, so the port missed hold on its outputs at BC (133.9 ps arrival against 150 ps)
  and behind its inputs at WC (173.1 ps against 191.0 ps). Referred to its reference register,
  the same placed port has +21.8 ps on those outputs and +20.0 ps behind those inputs before
  any hold repair.

The change also moves the maximum delays by the reference register's clock latency. Before the
tree that latency is zero, so a ``make synth`` figure changes only on paths from an input port,
which lose the 130 ps, and on paths to an output port, which gain it. Every synthesis figure in
this document but the ``tri_core`` and ``tri_vec`` runs on 9a21194 was measured with the earlier
constraints and has not been rerun. Each has more than 430 ps of setup slack, so none can fall
under the 300 ps budget by the change. Layouts on d3667d7 or later use the current constraints.
Of the earlier layouts, two were timed again with the current SDC, and ``tri_sync``,
``tri_bank``, ``tri_ctrl``, ``tri_axi`` and ``tri_vec_perm`` were laid out again with it
(Layouts).

Timing before placement
~~~~~~~~~~~~~~~~~~~~~~~

``syn/timing.tcl`` and ``syn/paths.tcl`` time a synthesized netlist with the ideal clock at every
register and add two false paths of their own (``syn/unplaced.tcl``), never in
``constraint.sdc``:

- from ``rst_n``, because the reset fans out to every control register without buffers until
  placement
- from ``u_rst_sync.stage_reg*`` in the cluster, whose last register drives the same reset net

The routed timing includes both. Synthesized netlists have no wires, so their timing is
optimistic. Hold is repaired by the flow after the clock tree, so ``make synth`` fails on setup
only, and a small negative hold before the tree (-0.9 ps below) is no miss.

Results
-------

Synthesis is met when the worst setup slack at WC keeps the 300 ps budget. Blocks were run with
their default parameters (vector units, SECDED and PMP present) unless a row names others. Cells
and area are those of Yosys (``synth_stat.txt``) and include the RAM macros, 3355 um\ :sup:`2`
each for ``fakeram7_2048x39``, 2750 um\ :sup:`2` for ``fakeram7_256x256`` and 229.3 um\ :sup:`2`
for ``fakeregfile_64x64``. Slack is in ps, and hold is before the clock tree and hold repair.
Path arrivals count from the clock edge at the clock port, so with the earlier constraints a
path from an input port starts at 600 ps and one from a register at 130 ps plus its
clock-to-output time.

Full cluster
~~~~~~~~~~~~

``make synth BLOCK=tri_cluster`` synthesizes the default build hierarchically. The slang frontend
elaborates one module per instance, 2,416 design modules on commit fb0d742. That commit is
older than the move of the network's system node paths into port modules (56f24d7), so
``tri_net`` differs from the release tree, and the cluster has not been synthesized since.
``syn/share_modules.tcl`` writes the elaborated design out, and ``syn/share_modules.py`` merges
the copies that are equal once the numbers in the names of their internal objects are set aside.
323 design modules remain. One core, vector unit, load-store unit, cache and bank module serve
every instance, because the hart and tile numbers are ports of ``tri_core`` and ``tri_vlsu``
rather than parameters. Modules with more than one copy left differ in their parameters:

- ``tri_tile``, ``tri_tilexbar`` and ``tri_xbar_rsp_steer`` by ``TILE_ID`` (four each)
- the network links by their destination tile
- the DMA channel by its source number
- a few queues, skid buffers and vector lanes by their widths

The same script keeps ``tri_tile``, ``tri_core``, ``tri_vec``, ``tri_vlsu``, ``tri_icache``,
``tri_bank`` and ``tri_tilexbar`` as levels, each with its submodules flattened into it, and
flattens the submodules of ``tri_dma`` into it. ABC then maps each of these units as one
netlist, as when the unit is synthesized alone. The tile is kept so that it can be timed and
simulated as a netlist. The platform's ``SYNTH_MINIMUM_KEEP_SIZE`` of 1000 gate equivalents
keeps the system node's units, the network and its links as levels and flattens the rest into
their parents, which leaves 35 modules below the cluster.

The run of ``make synth BLOCK=tri_cluster FLOW_CORES=4`` on fb0d742 took 1 min 23 s to
elaborate and merge, 51 min 56 s in Yosys with a peak of 2.9 GB (39 min of it in ABC), and
3 min 2 s with a peak of 14.5 GB to read the netlist into OpenROAD, which flattens it into
6,347,118 instances. Its own timing step at both corners was killed by the kernel for memory
with OpenROAD at 23.2 GB, while nothing else of size ran but the mutant stage of a CI run. We
therefore time the netlist one corner at a time. Without a swap file, a WC run with the
register-to-register report was killed in that report and a BC run in its list of worst
endpoints, each after writing its summary. With a 16 GB swap file on the build machine both
runs of the table passed, in 7 and 8 minutes.

.. list-table:: Cluster timed whole, ``make synth-timing BLOCK=tri_cluster TIMING_CORNER=WC TIMING_REG2REG=0`` and ``TIMING_CORNER=BC``, commit fb0d742
   :header-rows: 1

   * - Cells
     - Area (um\ :sup:`2`)
     - Setup WC / BC
     - Hold WC / BC
     - Result
   * - 6,347,042 and 76 macros
     - 993,120
     - 479.8 / 1766.0
     - 2.6 / -0.9
     - met, register-to-register report left out

The worst path at WC runs in tile 0 from the fetch PC register of core 2 through the core's
logic, through seven buffers in series that each drive 8 to 10 loads, then through 24 cells of
the instruction cache, and ends at the chip enable of the cache's data RAM at 2600.2 ps. The
30 worst endpoints are that enable and the cache's port and miss registers in the four tiles
(479.8 to 494.1). The worst path out of a RAM runs from a bank RAM of tile 1 to a core's store
data register (1219.2). Hold at BC is -0.9 ps from the cache refill data register to the RAM
data input, as in the tile runs, with a total of -654.6 ps.

The first timing of an earlier cluster netlist failed setup at WC by 4394.2 ps (-162.8 ps at BC)
on the synchronized reset. The last register of ``u_rst_sync`` drives the reset of every control
register through one buffer of fanout 2,393 (3,786 ps) before placement, which is why that
register is cut in the timing before placement. The reset tree is timed only after placement,
which has not been run for the cluster.

.. list-table:: Modules of the cluster netlist, ``make synth-modules BLOCK=tri_cluster`` and ``make module-timing BLOCK=tri_cluster MODULE=<module>``, commit fb0d742
   :header-rows: 1

   * - Module
     - Instances
     - Cells / area (um\ :sup:`2`) each
     - Setup WC / hold BC
   * - ``tri_tile`` of tile 0
     - 1 (4 tiles)
     - 1,482,451 (17 macros) / 233,842.0
     - 479.8 / -0.9
   * - ``tri_core``
     - 16
     - 57,534 / 7162.9
     - 882.9 / 7.3
   * - ``tri_vec``
     - 16
     - 212,705 / 24,595.7
     - 995.6 / 23.2
   * - ``tri_vlsu``
     - 16
     - 52,054 / 6654.3
     - 1308.3 / 23.2
   * - ``tri_icache``
     - 4
     - 50,412 (1 macro) / 8974.2
     - 1295.4 / -0.9
   * - ``tri_bank``
     - 32
     - 5371 (2 macros) / 7434.4
     - 1319.4 / 3.9
   * - ``tri_addr_map``
     - 33
     - 473 / 52.1
     - 1105.2 / 5.5
   * - ``tri_tilexbar`` of tile 0
     - 1
     - 97,962 / 11,528.1
     - 793.0 / 6.7
   * - ``tri_tilexbar`` of tile 1
     - 1
     - 97,401 / 11,471.2
     - 755.3 / 3.6
   * - ``tri_tilexbar`` of tile 2
     - 1
     - 98,836 / 11,604.4
     - 721.4 / 3.6
   * - ``tri_tilexbar`` of tile 3
     - 1
     - 97,720 / 11,483.1
     - 732.2 / 6.7
   * - ``tri_net``
     - 1
     - 225,700 / 28,307.3
     - 1064.3 / 12.1
   * - ``tri_ctrl``
     - 1
     - 71,194 / 9681.6
     - 1159.4 / 23.7
   * - ``tri_dma``
     - 1
     - 67,875 (8 macros) / 10,471.0
     - 1114.5 / 21.2
   * - ``tri_sync``
     - 1
     - 13,468 / 1647.4
     - 1304.2 / 23.2
   * - ``tri_sysnode_hostrsp``
     - 1
     - 13,922 / 1983.8
     - 1472.0 / 23.2
   * - ``tri_sysnode_host``
     - 1
     - 10,717 / 1357.3
     - 1570.8 / 23.2
   * - ``tri_sysnode_regbus``
     - 1
     - 1221 / 156.3
     - 1398.3 / 23.2
   * - ``tri_axi_slave``
     - 1
     - 9393 / 1321.2
     - 1755.0 / 12.1
   * - ``tri_axi_master``
     - 1
     - 3753 / 529.1
     - 1566.9 / 12.1
   * - ``tri_cluster`` (whole, ``make synth-modules``)
     - 1
     - 6,347,118 (76 macros) / 990,798.1
     - 479.8 / -0.9

Cells and area include the submodules and the macros. The tiles have 1,481,890 to 1,483,325
cells. ``make module-timing`` times the module's netlist from the cluster run on its own, with
the block's port delays at its ports, so a path that enters or leaves the module is timed against
those delays rather than against its real neighbours. Each module took under a minute, and the
tile 4 min at 9 GB. The whole cluster's slack is its own timing above. Every module keeps more
than 300 ps at WC. Tile 0 keeps 479.8 ps, on the same path as the whole cluster, and the least of
the units is ``tri_tilexbar`` of tile 2 with 721.4 ps. A module named by its instance path takes
a backslash before each bracket, as in
``MODULE='tri_tile$tri_cluster.gen_tile\[0\].u_tile'``.

Two earlier cluster runs explain the settings above:

- The first run, on an earlier tree (commit not recorded), kept ``tri_dma``'s descriptor unit,
  2D mapper and staging unit as levels and did not keep the tile. It gave 6,683,688 cells and
  76 macros and 216.8 ps of setup slack at WC, 83.2 ps short of the budget. Its worst path ran
  inside DMA channel 0 from a register of ``u_desc`` through ten fanout buffers in series
  (498 ps), the channel's next-address logic, the mapper and the staging unit's space check into
  ``u_stage/reserved_reg[4]``. ABC maps one level at a time and could not restructure that path
  across levels. Timed on its own from that netlist ``tri_dma`` kept 103.9 ps, against 1164.4 ps
  synthesized flat alone. With ``SYNTH_FLATTEN_MODULES`` the DMA keeps 1114.5 ps as a module and
  is not among the 30 worst endpoints.
- A run on commit 4893032 kept only ``tri_tile`` and was stopped after 2 h 30 min in Yosys's
  ``share`` pass of the second coarse synthesis, with no netlist. The flow's size rule
  (``keep_hierarchy -min_cost``) does not look inside a module that is already kept, so every
  unit was flattened into its tile, and each tile was one module of about 1.5 million cells with
  816 cells for ``share`` to consider. Keeping the tile's units as well brought ``share`` down
  to about two minutes.

Units synthesized alone
~~~~~~~~~~~~~~~~~~~~~~~

Each row is the latest ``make synth BLOCK=<top>`` of the unit, with ``BLOCK_PARAMS`` where the
parameters column names any. The c959c27 and 9a21194 runs used ``FLOW_CORES=2``, and the note
gives the wall time of the c959c27 and 9a21194 runs, which shared the machine with a layout. The
RTL of ``tri_core`` and ``tri_vec`` is the same on c959c27, 7915068 and 9a21194. Where the commit of a run was not recorded the table
says so.

.. list-table:: Units synthesized alone, ``make synth BLOCK=<top> BLOCK_PARAMS=<parameters>``
   :header-rows: 1

   * - Block, parameters
     - Cells / area (um\ :sup:`2`)
     - Setup WC / BC
     - Hold WC / BC
     - Commit
     - Note
   * - ``tri_bank``, default, with the debug marker
     - 4,961 and 2 RAMs / 7470.0
     - 1496.7 / 1864.2
     - 47.8 / 3.2
     - 6ce253f
     - 4997 and 2 RAMs / 7408, 1339.2 / 1711.1 and 38.1 / 3.9 before debug (commit not
       recorded)
   * - ``tri_core``, default, with debug mode and triggers, the check report and loads and
       stores without a dispatch credit
     - 61,289 / 7664.0
     - 964.2 / 1395.8
     - 15.5 / 3.2
     - ac7e9fc, current constraints (``BLOCK_F=rtl/core/tri_core.f``). 61,713 / 7697.8 and
       877.3 / 1353.3 on d38d559 before the range pointer change, 62,019 / 7728.5 and
       940.3 / 1383.5 on 39ed1e5 before the credit change, 61,448 / 7648 and
       847.3 / 1473.5 on 84f2215 before the check report, 61,564 / 7680.8,
       987.3 / 1524.9 and 15.5 / 3.2 on 0ea82ce and again on 6ce253f, 62,007 / 7720.9 and
       943.0 / 1390.8 on 37034f7
     - above the 60,000 cells of a laid-out unit; 56,947 / 7132.6, 935.2 / 1384.7 and 13.4 /
       3.2 on 9a21194 before debug, in 5.4 min
   * - ``tri_dbg``, default
     - 8,605 / 1178.1
     - 1310.7 / 1563.3
     - 47.8 / 3.2
     - the module before 9337851 (a five-line change), not otherwise recorded
     - with tri_dbg_cmd and tri_dbg_sba
   * - ``tri_axi``, default, with the system bus port
     - 14,269 / 2018.0
     - 1534.4 / 1674.2
     - 22.6 / 3.6
     - 85c5a08 (``BLOCK_F`` of its own files)
     - 12,731 / 1789.1 and 1573.5 at WC before the port (3654360)
   * - ``tri_sysnode_regbus``, default, with the debug block
     - 1,801 / 211.4
     - 1379.0 / 1594.9
     - 47.8 / 3.2
     - 48e4e76 (``BLOCK_F`` of its own files)
     - 1,368 / 156.7 and 1311.1 at WC before (3654360)
   * - ``tri_icache``, default
     - 50,291 and 1 RAM / not read
     - 1349.0 / 1586.4
     - 26.2 / -0.9
     - c959c27
     - 3.0 min
   * - ``tri_vlsu``, default, with the issue after the hand-over
     - 65,841 / 8396.5
     - 1024.0 / 1753.8
     - 47.8 / 3.2
     - d906767, the RTL of the current tree
     - four instructions accepted, above the 60,000 cells of a laid-out unit. 66,596 / 8469.4
       and 979.2 / 1722.3 on 4f50546 before the issue input, 56,220 / 7108
       and 999.1 / 1732.3 on 4408cc5 with the check walker that followed the sequencer,
       51,614 / 6608.1 and 1083.3 / 1776.7 on 6ce253f before it, 51,754 cells and
       1201.1 / 1891.9 on c959c27, in 6.1 min
   * - ``tri_vec``, default, with the hand-over at queue entry
     - 214,650 / 24,896.4
     - 896.4 / 1376.7
     - 16.2 / 3.2
     - a9cdd86, the RTL of the current tree, current constraints
     - eight queue entries. 212,640 / 24,619.2 and 949.2 / 1393.2 on 9a21194 before the
       hand-over, 24.5 min, eight in-flight tags (205,357 cells before them). 54.7 / 23.2 of
       hold on 7915068 with the earlier constraints
   * - ``tri_tilexbar``, default, with the debug marker
     - 98,978 / 11,626.7
     - 744.4 / 1291.6
     - 14.5 / 3.2
     - 6ce253f
     - above the 60,000-cell budget. 98,509 / 11,587, 716.2 / 1287.6 and 14.5 / 6.7 on
       c959c27 (attempt 4 below), in 10.2 min
   * - ``tri_tilexbar``, ``TILES 2``
     - 53,282 / 6105.6
     - 865.8 / 1351.4
     - 14.5 / 6.7
     - not recorded
     - RTL of crossbar attempt 2 (88,945 cells at full size then)
   * - ``tri_net``, default
     - 231,250 / not read
     - 1089.6 / not read
     - not read / 12.1
     - not recorded
     - with the aged bulk pick (227,631 cells and 1154.4 ps before it)
   * - ``tri_net``, ``TILES 2``
     - 41,576 / 5349.4
     - 1228.1 / 1523.3
     - 2.6 / 12.1
     - not recorded
     - same commit as the full-size run of 227,631 cells
   * - ``tri_dma``, default
     - 68,742 and 8 register files / not read
     - 1114.9 / not read
     - 21.2 / not read
     - not recorded
     - with the quad FIFO (62,167 cells before it), above 40,000 cells
   * - ``tri_ctrl``, default
     - 72,308 / 9826.9
     - 1132.3 / 1480.1
     - 19.2 / 9.7
     - not recorded
     -
   * - ``tri_ctrl``, ``PERF_HARTS 8``
     - 41,047 / 5509.4
     - 1168.4 / 1498.3
     - 28.2 / 22.9
     - not recorded
     - same source as the row above
   * - ``tri_vec_issue``, default, with the hand-over at queue entry
     - 20,732 / 2512.9
     - 1075.6 / 1456.8
     - 8.5 / 3.2
     - 7f4cae0, the RTL of the current tree (``BLOCK_F=rtl/vec/tri_vec_issue.f``)
     - the own level of ``tri_vec``, with two ``tri_vec_decode``, eight queue entries.
       17,593 / 2083.7 and 1071.9 / 1454.6 on d906767 with four, 17,416 / 2086.9 and
       1101.2 / 1466.5 on 8f87eec before the hand-over
   * - ``tri_dma_ctrl``, default
     - 1,964 / 204.7
     - 1502.5 / 1655.0
     - 14.5 / 4.0
     - 6ce253f (``BLOCK_F=rtl/sys/tri_dma_ctrl.f``)
     - the own level of ``tri_dma``, 1,606 pins
   * - ``tri_vec_regfile``, ``WIDTH 64``
     - 43,546 / 4904.1
     - 1467.2 / 1638.3
     - 31.6 / 16.8
     - not recorded
     -
   * - ``tri_sysnode_host``, default
     - 10,773 / not read
     - 1614.5 / not read
     - not read
     - not recorded
     -
   * - ``tri_rst_sync``
     - 6 / 1.4
     - 2274.1 / 2342.1
     - 48.8 / 3.8
     - RTL of c7f17d5
     - internal and port reset
   * - ``tri_tile``, ``ENABLE_VECTOR 0``
     - 373,421 and 17 RAMs / 102,655
     - 553.5 / 1337.6
     - 22.3 / -0.9
     - not recorded
     - run 3 (Tile)

Every unit meets the 300 ps budget. ``tri_port_gate``, one two-input AND on each AXI READY and
VALID and host interrupt between the pins and tri_sysnode, and ``tri_xbar_core_map`` hold no
register and are timed against the virtual clock (Constraints). Their figures are those of their
layouts (Routed blocks). The area of ``tri_tilexbar`` comes from an earlier run with
the same cells and slack, and an earlier run of ``tri_icache`` with one cell more had
9014 um\ :sup:`2`. In c959c27 ``tri_core`` has 73 cells fewer and 107.3 ps less setup slack, and
``tri_vlsu`` 2,381 cells fewer and 36.3 ps more, than in their runs before the hart number
became a port (fa19e83). ``tri_vec`` has 1,467 cells more and 24.3 ps less slack than in its
previous run. Its vector register file is synthesized to flip-flops, so its netlist needs no RAM
model. Five units are above the limits of a unit layout: ``tri_dma`` (laid out by its two
channels and ``tri_dma_ctrl``), ``tri_tilexbar`` and ``tri_net`` (two tiles, or by units),
``tri_ctrl`` (``PERF_HARTS`` 8) and ``tri_vec`` (by its submodules and ``tri_vec_issue``).

Paths of the units
~~~~~~~~~~~~~~~~~~

The paths below are at WC. Several come from a run before the one in the table, as noted.

- ``tri_bank`` (from the run before the table's, which printed only its summary). The worst path
  runs from ``u_ram.u_low`` (218 ps clock to output) through the SECDED decoder and the response
  multiplexer to ``m_rsp[12]``, arriving at 1072.2 ps. A request reaches the enable pin of
  ``u_ram.u_high`` from ``s_req[55]`` at 1156.3 ps, so the bank spends about 556 ps between its
  request port and the RAM pins, in the FIFO word match and the write-through decision. The
  write data and address are selected by operation class with each source encoded ahead of the
  select, so neither the match nor the SECDED encoder lies on the data path to the RAM. Before
  this change the bank spent about 930 ps from its port to the RAM pins. Hold at BC is tightest
  from ``ecc_inject_mask[0]`` to the RAM data input (3.9), because the RAM's hold time is 50 ps.
- ``tri_core`` (c959c27). The worst path runs from a decode-stage register through the address
  adder to ``m_map_addr``. Outside the tile the mapper is not in the netlist, so the path is cut
  at the mapping port (``m_map_addr`` out, ``m_map_dest`` and ``m_map_index`` in), where the
  port delays stand in for the mapper. ``make paths BLOCK=tri_core`` on an earlier core without
  the ordering table (43,639 cells, commit not recorded) put the address at ``m_map_addr[26]``
  at 1211.7 ps, which left the tile about 1,600 ps for the mapper, the request register's
  setup and the 300 ps margin. The tile's path groups time the whole path (Tile). The tightest
  hold at BC is ``m_data_req_ready`` to ``perf_event[2]`` without a register (7.3).
- ``tri_icache`` (same slack as c959c27, from ``make synth`` and ``make paths BLOCK=tri_icache``
  on the committed RTL). The worst path is the lookup, from ``s_fetch_req_valid[0]`` through
  arbitration and the tag compare to ``port_line_reg[105]``, arriving at 1761.5 ps. The worst
  path into the RAM keeps 1366.9 ps, and the pseudo-LRU bits are reached only from the
  deferred touch and the fill registers (slack 2197.1). Hold at BC is -0.9 ps from
  ``u_refill.fill_data`` to the RAM data input. In the tile the lookup can start in a core's
  fetch unit, so the cache alone times far better than inside the tile.
- ``tri_vec`` (7915068). The worst path runs from the input ``s_vlsu_wr_slot`` to the output
  ``s_vlsu_wr_grant``. The worst register-to-register path, from a funct6 register of the
  multiply-add sequencer into a partial product register of the multiplier, keeps 986.3 ps.
- ``tri_net``. At full size the worst path runs from ``s_net_req_dst[2]`` to
  ``s_net_req_ready[6]``, and at two tiles from ``s_net_req_valid[8]`` to
  ``s_net_req_ready[12]`` at 1171.9 ps. It runs from a vector unit's request through its link's
  lane allocation to the port's ready, which answers in the cycle of the request by design
  (``xbar.rst``, Request link).
- ``tri_tilexbar`` at two tiles keeps the worst path of the full size, from ``s_net_req[491]``
  to ``m_bank_req[430]`` at 1534.2 ps. Much of the crossbar does not depend on the tile count.
  The eight system node lane buffers alone hold 2,208 of its 4,514 flip-flops, and the vector
  queues and the local harts' share of the bank multiplexers stay as they are, so the reduced
  crossbar is below 60,000 cells but above 40,000.

Every flip-flop comes out of this flow's mapping as ``DFFHQx4_ASAP7_75t_R``, so the sequential
area is large (29 % of the bank's core, 19 % of the crossbar).

Tile crossbar
~~~~~~~~~~~~~

The first crossbar mapped and arbitrated in the execute cycle and failed setup at WC by
241.5 ps on 553 bank request endpoints, with 103,074 cells and about 1,780 ps of logic from its
source queue registers to the bank port. We then moved the mapping into the core's decode stage,
kept one-hot bank selects in the source buffers, replaced the search and index multiplexers by
prefix-OR round-robin picks and one-hot AND-OR multiplexers, and cut the hart buffers to two
presented positions. Four attempts followed, and none came under the 60,000-cell budget.

.. list-table:: Crossbar attempts, ``make synth BLOCK=tri_tilexbar`` (commits not recorded, attempt 4 is the committed RTL of c959c27)
   :header-rows: 1

   * - Attempt
     - Cells
     - Setup WC
     - Worst path
   * - 1: registered mapping, one-hot arbitration
     - 84,883
     - 691.8
     - ``s_net_req[284]`` to ``m_bank_req[125]`` at 1708.2 ps
   * - 2: each hart's position picked per bank before the multiplexer
     - 88,945
     - 783.0
     - ``s_net_req[1045]`` to ``m_bank_req[332]`` at 1617.0 ps
   * - 3: bulk tiers in the arbiters, bulk class not multiplexed
     - 87,593
     - 794.0
     - ``s_net_req[284]`` to ``m_bank_req[5]``
   * - 4: as 3, with eight-entry system node lane buffers
     - 98,509
     - 716.2
     - not read

The worst path starts at the link ingress register in ``tri_net`` and runs through the source
compare of the remote hart's lane, its bank select, the round-robin pick and the one-hot
multiplexer, about 1,020 ps of logic in attempt 2 (1,110 ps in attempt 1). The worst
register-to-register path of attempt 2 runs from a link ingress head pointer into a hart buffer
(slack 1932.2). Attempt 2 mapped to more cells than attempt 1, with 6,738 flip-flops and 13,133
buffers inserted for fanout, and we find the remaining cells mostly in the eight bank
multiplexers of 24 candidates each. The bulk tiers alone cost about six cells per arbiter (319
to 325 cells in ``make synth BLOCK=tri_xbar_bank_arb``, setup slack 1395.9), but the first
crossbar run with them mapped to 91,337 cells (749.3 ps). Driving the bulk class of a bulk grant
as a constant, since every bulk head is of the bulk class, brought it to 87,593. The lane buffers
then grew from four to eight entries to cover the seven-cycle credit loop of the system node
lanes, which added about 11,000 cells. The fewest cells were those of attempt 1 (84,883).

Tile
~~~~

The tile is synthesized with ``make synth BLOCK=tri_tile BLOCK_PARAMS="ENABLE_VECTOR 0"`` from a
clean copy of the committed RTL (commits not recorded). It leaves out its four ``tri_vec``
instances, because a tile with them is too large for one synthesis run on our build machines.
The tile as built by default has been timed only as a module of the cluster netlist (Full
cluster). The tile has not been synthesized on its own since ``syn/share_modules.tcl`` began to
keep its units as levels. The runs below were run with ``SYNTH_MEMORY_MAX_BITS=5376`` on the
command line for the cache tags (``tag_reg``, 256 x 21 bits in one array), which have since been
split into one array per way and are flip-flops either way.

The tile run before the request-path change (376,154 cells, an earlier crossbar) failed setup at
WC by 1454.7 ps (total -3533987 ps) and was stopped in the floorplan step, whose timing repair
worked on the failing paths for four minutes without closing them. Its figures come from
``syn/timing.tcl`` on its synthesized netlist. It came before the minimum port delays and the
pre-tree latency of the earlier constraints, so its hold figures are not given and its arrivals
have no latency on the registers. Setup failed at
609 register inputs in each of the eight banks, at 832 RAM input pins and at the eight
``ecc_inject_done`` outputs. The worst path ran from the input ``region_cfg[4]`` through the
mapper of source 3, the arbiter of bank 6, the bank's reservation table (the SC check) and its
write decision to ``ecc_inject_done[6]`` at 3854.7 ps. A core's registered request address
reached a bank's write FIFO through the mapper and arbiter in the same cycle (-760.8 ps), while
the response side met with 1151.3 ps. The request-path change removes each piece of that path.
The mapping ends in the core's decode register, the SC lookup no longer steers the port, and
``ecc_inject_done`` is registered.

.. list-table:: Tile runs after the request-path change, ``make synth BLOCK=tri_tile BLOCK_PARAMS="ENABLE_VECTOR 0"``
   :header-rows: 1

   * - Run
     - Cells (17 RAMs)
     - Area (um\ :sup:`2`)
     - Setup WC / BC
     - Worst path at WC
   * - 1: before the second crossbar attempt and the two bank write-path changes
     - 359,875
     - 101,113
     - 173.0 / 1429.1
     - ``u_icache/u_refill.fill_slot`` through the slot's line address and the set
       multiplexers to ``u_icache/u_tags/plru_reg``
   * - 2: fill victim chosen from the set state copied at the last beat
     - 373,487
     - 102,632
     - 188.3 / 1346.1
     - ``u_icache/u_refill.fill_slot`` through a fill response to core 0, its fetch unit's next
       request, the lookup and the hit's pseudo-LRU update to ``u_icache/u_tags/plru_reg[108]``
       at 2934.0 ps
   * - 3: pseudo-LRU touch of a hit deferred by one cycle
     - 373,421
     - 102,655
     - 553.5 / 1337.6
     - the same fill response, next request and lookup into the demand slot's line address
       ``u_icache/u_refill.slot_line[16]`` at 2557.2 ps

Hold at BC is -0.9 ps in each run. Runs 1 and 2 missed the 300 ps budget, and their 30 worst
endpoints are all pseudo-LRU bits of the cache. In run 1 the fill's slot multiplexer and set
multiplexers ran into these bits. Run 2 removed them from the fill, and the path then found a
second route into the same bits. A fill answers a waiting core, the core's fetch unit presents
its next request in the same cycle as the fetch port allows, and the cache looks it up and
marks the hit way. Run 3 registers the hit and marks the way in the next
cycle (``icache.rst``), so the lookup ends at a register instead of the 192 pseudo-LRU bits, and
the tile meets setup with 553.5 ps. The worst path into a RAM (the cache data array) keeps
643.3 ps.

.. list-table:: Path groups of tile run 3, ``make paths BLOCK=tri_tile`` at WC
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
     - ``s_net_req[491]`` through bank 0's port (1663.4 ps) to
       ``gen_bank[0].u_bank/u_ram/u_high``
     - 2218.6
     - 861.4
   * - core decode path
     - ``gen_core[2].u_core/u_fetch/fd_instr[16]`` through the register read, the bypass, the
       address add (1218.0 ps at the mapper inputs) and the data PMP check to ``e_mem_req``
     - 2105.4
     - 1006.3
   * - instruction cache
     - the worst path of run 3
     - 2557.2
     - 553.5

A group's worst path may start at a tile input, which has 600 ps of input delay, and the
arrival at the bank port is the latest at any driver of the crossbar's bank request nets. The
crossbar takes 1,069 ps from the network ingress input to the bank port, about 70 ps over its
budget of about 1,000 ps, and the bank takes 555 ps from its port to the RAM pins, within its
budget of about 600 ps. In the cluster the ingress input comes from a register of ``tri_net``,
and both paths keep more than 630 ps of slack in this netlist. The core's decode path through the
mapper and the PMP keeps 1006.3 ps, so the carry-save compares named as the fallback for this
path are not needed. In run 2 the same groups had 592.2, 1043.5, 816.8 and 858.2 ps.

Layouts
-------

A block is laid out by ``make pnr BLOCK=<top>``, with ``BLOCK_PARAMS`` for a reduced size, and
``make pnr-results`` prints its routed figures. A layout is met when every net is routed, the
detailed router leaves no violation, and the setup and hold slack at WC and BC are not negative,
all timed after routing with extracted parasitics. Cells are the standard cells after routing
without fill and tap cells, and the area adds the RAM macros, as ``make pnr-check`` counts them.
Utilisation is the share of the core taken by cells and macros in the flow's final report
(``logs/asap7/<top>/base/6_report.log``) of the same run. Slack is in ps.

Layout list
~~~~~~~~~~~

``make pnr`` without ``BLOCK`` lays out the blocks of ``syn/blocks.txt``, each with its file list
and parameters, one after another, and then checks them all with ``syn/results.sh``. It fails if
a block's run fails or if a block has no met result. The list holds every unit of the cluster:

- the tile by its units: ``tri_core``, ``tri_vlsu``, ``tri_icache``, ``tri_bank``,
  ``tri_tilexbar`` (``TILES`` 2), the debug link end ``tri_tile_dbg`` and a core's mapper
  ``tri_xbar_core_map``, and ``tri_vec`` by ``tri_vec_issue``, ``tri_vec_alu_seq``,
  ``tri_vec_md_seq``, ``tri_vec_perm`` and ``tri_vec_regfile`` (``WIDTH`` 64)
- the network by its request, response and register links and its system node port
- the system node by ``tri_axi``, ``tri_ctrl`` (``PERF_HARTS`` 8), ``tri_dbg``, ``tri_dma_chan``,
  ``tri_dma_ctrl``, ``tri_sync``, ``tri_sysnode_host``, ``tri_sysnode_hostrsp`` and
  ``tri_sysnode_regbus``
- at the cluster level, the reset synchronizer ``tri_rst_sync`` and ``tri_port_gate``

The levels that only join units (``tri_cluster``, ``tri_tile``, ``tri_vec``, ``tri_dma``,
``tri_net`` and ``tri_sysnode``) are in no layout. Besides wires they hold a few gates and
flip-flops, which on a chip are placed with the level: the tile's four event pulse registers
and the OR of each core's fence with the cache invalidation, and the network's ready, grant and
response hit gates. ``tri_vec_trace`` drives only monitor wires and is removed by synthesis.

The blocks run one after another because the detailed router of the largest takes most of the
build machine's memory. The router builds the routing windows of a quarter of the die as one
batch and keeps all of them until the batch ends, so its memory follows the amount routed per
batch, not its thread count. ``tri_vlsu`` is the largest. Laid out at 38 % use, its router
peaked at 20,267 MB in its first pass and 22,230 MB in its second (``5_2_route.log``), against
the 24,101 MB of the build machine, and it was killed by the kernel twice, at 16.6 and 19.7 GB,
while other jobs took 4 to 8 GB. The 38 % use took 7 % of the first pass's memory at the same
point (14.1 against 15.1 GB at 30 % use), less than the area, because the placer packs the cells
to the same density in either die. The run that met set ``MALLOC_MMAP_THRESHOLD_`` and
``MALLOC_ARENA_MAX`` in its environment, which lowered that point by a further 5 %, and
``syn/flow.mk`` now sets both for every flow run. So the list
runs on a 24 GB machine only with no other job of size beside it.

We lay out one block at a time on a build machine shared with simulation jobs. The first runs used
two threads at low priority. From the second attempt of ``tri_sync`` on we used six
(``FLOW_CORES=6``), except for four in the third ``tri_axi`` and seven in the first ``tri_ctrl``,
the first ``tri_vec_perm`` and ``tri_net``. The wall time is that of ``make pnr`` and depends more
on that load than on the block.

Routed blocks
~~~~~~~~~~~~~

The table holds the layout of each block that the release tree relies on. The second column
gives the port delays of the run (the earlier fixed ones or the current ones, Constraints) and
its hold margin.

.. list-table:: Routed blocks, ``make pnr BLOCK=<top> BLOCK_PARAMS=<parameters>`` and ``make pnr-results``
   :header-rows: 1

   * - Block and parameters
     - Commit, port delays, hold margin
     - Cells / area (um\ :sup:`2`)
     - Die (um), use
     - Setup WC / BC
     - Hold WC / BC
     - Unrouted / violations
     - Result, wall time
   * - ``tri_bank`` with the debug marker
     - fe66144, current, 50 ps
     - 5021 and 2 RAMs / 7492.7
     - 100.6 x 197.3, 40 %
     - 1009.7 / 1727.9
     - 54.4 / 26.9
     - 0 / 0
     - met, 1 h 3 min on one thread
   * - ``tri_tile_dbg``
     - d9f67bc, current, 20 ps
     - 3141 / 396.8
     - 30.6 x 30.6, 57 %
     - 1673.4 / 1739.9
     - 51.2 / 17.8
     - 0 / 0
     - met, 12 min
   * - ``tri_xbar_core_map``
     - dec7445, current, 50 ps
     - 576 / 57.6
     - 24.0 x 24.0, 16 %
     - 904.4 / 1392.4
     - 99.8 / 48.8
     - 0 / 0
     - met, 5 min
   * - ``tri_rst_sync``
     - dec7445, current, 50 ps
     - 23 / 2.7
     - 24.0 x 24.0, 2 %
     - 2164.1 / 2289.6
     - 72.2 / 54.9
     - 0 / 0
     - met, 2 min
   * - ``tri_port_gate``
     - dec7445, current, 50 ps
     - 106 / 8.1
     - 24.0 x 24.0, 3 %
     - 1651.0 / 1729.1
     - 95.4 / 47.5
     - 0 / 0
     - met, 2 min
   * - ``tri_sync``, attempt 3
     - 5de7398, current, 50 ps
     - 12,919 / 1644.8
     - 68.2 x 68.2, 41 %
     - 850.3 / 1350.0
     - 102.9 / 46.0
     - 0 / 0
     - met, 26 min
   * - ``tri_axi``, attempt 4
     - c4f1f76, current, 50 ps
     - 15,345 / 2045.5
     - 70.9 x 70.9, 46 %
     - 1465.1 / 1645.4
     - 63.0 / 43.8
     - 0 / 0
     - met, 13 min
   * - ``tri_axi`` with the system bus port
     - 9ece007, current, 50 ps
     - 16,582 / 2225.1
     - 73.8 x 73.8, 47 %
     - 1410.5 / 1594.8
     - 59.4 / 41.9
     - 0 / 0
     - met, 24 min
   * - ``tri_dbg``
     - 6134913, current, 50 ps
     - 11,056 / 1396.4
     - 58.3 x 58.3, 48 %
     - 1053.1 / 1491.9
     - 57.9 / 47.1
     - 0 / 0
     - met, 18 min
   * - ``tri_sysnode_regbus`` with the debug block
     - 2ab68b5, current, 50 ps
     - 2,496 / 266.6
     - 27.0 x 27.0, 52 %
     - 1207.6 / 1533.1
     - 99.9 / 47.5
     - 0 / 0
     - met, 7 min
   * - ``tri_dma_ctrl``
     - f0a4509, current, 50 ps
     - 4,105 / 364.1
     - 47.1 x 47.1, 20 %
     - 1176.6 / 1472.9
     - 66.2 / 43.7
     - 0 / 0
     - met, 5 min
   * - ``tri_vec_issue`` with the hand-over at queue entry
     - ac7e9fc (RTL of the current tree), current, 50 ps
     - 19,599 / 2489.1
     - 83.3 x 83.3, 40 %
     - 684.7 / 1251.8
     - 68.9 / 45.9
     - 0 / 0
     - met, 30 min
   * - ``tri_ctrl``, ``PERF_HARTS 8``, attempt 2
     - aba3ffe, current, 50 ps
     - 39,601 / 5566.8
     - 121.4 x 121.4, 41 %
     - 527.4 / 1170.4
     - 67.0 / 45.8
     - 0 / 0
     - met, 1 h 3 min
   * - ``tri_vec_perm``, attempt 3
     - c4f1f76, current, 50 ps
     - 33,593 / 4380.2
     - 108.7 x 108.7, 40 %
     - 1366.2 / 1953.3
     - 75.0 / 44.8
     - 0 / 0
     - met, 44 min
   * - ``tri_vec_regfile``, ``WIDTH 64``, attempt 2
     - 1645b2e, earlier, 50 ps, timed again with current
     - 43,319 / 4993.2
     - 114.7 x 114.7, 41 %
     - 815.5 / 1264.3
     - 117.9 / 24.7
     - 0 / 0
     - met, 1 h 56 min
   * - ``tri_sysnode_regbus``
     - 9e4963c, current, 50 ps
     - 2115 / 214.7
     - 23.8 x 23.8, 57 %
     - 1239.7 / 1548.6
     - 87.9 / 47.4
     - 0 / 0
     - met, 4 min
   * - ``tri_sysnode_host``
     - 9e4963c, current, 50 ps
     - 11,714 / 1462.9
     - 62.3 x 62.3, 44 %
     - 1239.5 / 1662.5
     - 61.9 / 40.9
     - 0 / 0
     - met, 12 min
   * - ``tri_sysnode_hostrsp``
     - 9e4963c, current, 50 ps
     - 16,037 / 2184.4
     - 74.9 x 74.9, 44 %
     - 1318.5 / 1584.9
     - 57.4 / 47.2
     - 0 / 0
     - met, 16 min
   * - ``tri_net_req_link``, one request link
     - cad51f5, current, 20 ps
     - 3117 / 490.5
     - 36.3 x 36.3, 49 %
     - 924.1 / 1373.6
     - 57.4 / 19.2
     - 0 / 0
     - met, 10 min
   * - ``tri_net_rsp_link``, one response link
     - d3667d7, current, 50 ps
     - 13,959 / 1614.4
     - 68.8 x 68.8, 39 %
     - 985.1 / 1424.6
     - 99.5 / 49.6
     - 0 / 0
     - met, 38 min
   * - ``tri_net_reg_link``, one register link
     - cad51f5, current, 20 ps
     - 1235 / 180.0
     - 23.7 x 23.7, 48 %
     - 1695.6 / 1751.1
     - 29.9 / 19.0
     - 0 / 0
     - met, 4 min
   * - ``tri_net_sys_port``, the system node port of one tile
     - d3667d7, current, 20 ps
     - 2982 / 507.1
     - 41.1 x 41.1, 38 %
     - 2235.2 / 2323.8
     - 22.0 / 17.3
     - 0 / 0
     - met, 4 min
   * - ``tri_vec_alu_seq``
     - cad51f5, current, 50 ps
     - 35,660 / 3917.0
     - 103.8 x 103.8, 40 %
     - 837.2 / 1660.8
     - 87.6 / 48.0
     - 0 / 0
     - met, 56 min
   * - ``tri_vec_md_seq``
     - 9e4963c, current, 50 ps
     - 47,315 / 5880.5
     - 125.5 x 125.5, 40 %
     - 445.2 / 1663.4
     - 76.0 / 46.0
     - 0 / 0
     - met, 49 min
   * - ``tri_core`` with debug mode, triggers, the check report and credit-free vector loads
       and stores
     - ac7e9fc (RTL of the current tree), current, 50 ps
     - 60,731 / 7815.1
     - 142.4 x 142.4, 41 %
     - 320.8 / 1474.7
     - 65.5 / 38.1
     - 0 / 0
     - met, 1 h 26 min
   * - ``tri_icache``, attempt 2 at 30 % use
     - 9a21194, current, 50 ps
     - 49,720 and 1 RAM / 9232.9
     - 177.7 x 177.7, 31 %
     - 231.6 / 1293.0
     - 67.6 / 21.9
     - 0 / 0
     - met, 2 h 14 min
   * - ``tri_vlsu`` with the issue after the hand-over, at 38 % use
     - 41ac142 (RTL of the current tree), settings of ebef2f3 from the floorplan on and of
       b1a937c for the router, current, 50 ps
     - 64,336 / 8531.8
     - 152.6 x 152.6, 39 %
     - 396.5 / 1569.1
     - 57.0 / 40.9
     - 0 / 0
     - met, 4 h 13 min of steps, 3 h 24 min of them in the router
   * - ``tri_dma_chan``, one DMA channel
     - 1ce45ff, current, 50 ps
     - 35,343 and 4 RAMs / 5477.2
     - 118.3 x 118.3, 42 %
     - 241.5 / 1393.3
     - 68.3 / 45.0
     - 0 / 0
     - met, 52 min
   * - ``tri_tilexbar``, ``TILES 2``, at 30 % use, before the debug marker
     - aba3ffe, current, 50 ps
     - 62,951 / 7731.6
     - 162.4 x 162.4, 31 %
     - 184.5 / 1003.9
     - 67.3 / 38.6
     - 0 / 0
     - met, 1 h 33 min

The crossbar's layout is its first attempt, on aba3ffe, whose RTL is that of the release tree,
before the debug marker. With the marker it has been laid out only to global routing (Blocks
not laid out).
Its synthesis step gave 63,129 cells and 7530.8 um\ :sup:`2`, a little above the 60,000 cells
of a unit, where the RTL of crossbar attempt 2 had given 53,282 (Units synthesized alone). The
detailed router's peak of 23.7 GB is the most of any layout here (Detailed router), and the
machine did not swap.
The worst setup path at WC runs from the input ``rst_n`` through the bank arbitration of the
request side to the output ``m_bank_req[426]``, arriving at 2463.1 ps against 2647.6 ps, with
1615.5 ps between the two ports against the 1800 ps that the port delays leave a path from an
input to an output. The worst register-to-register path keeps 1267.0 ps, and the tightest hold
at BC is from ``link_credit_reg`` to ``m_net_credit[1]`` (38.6).

The second layout of ``tri_icache`` ran at the 30 % use of ``syn/config.mk``, which gives the
wires around the data RAM more room than the first attempt had at 40 % (Blocks not laid out). Its
detailed router took 1 h 35 min on six threads with a peak of 17.8 GB, beside two gate-level
builds and a CI run that pushed the machine into swap. Its passes left 18,290, 3,567, 2,776, 69,
5, 4, 4 and 0 violations.

``tri_ctrl``, ``tri_axi`` and ``tri_vec_perm`` were laid out again with the current constraints on
aba3ffe and c4f1f76, so every layout of the table uses them but that of ``tri_vec_regfile``, which
was timed again with them. The second attempt of ``tri_vec_perm`` with them, on 5de7398, was
stopped for time in the detailed router's first pass (5,240 violations at 70 % of it, after 7 min
28 s), and the third met. Two earlier layouts still had their routed databases and were timed
again with ``make pnr-check BLOCK=<block> TIMING_SDC=syn/constraint.sdc``, which reads the current
SDC over the routed design's own constraints (with those alone it reproduces the routed figures
exactly).

.. list-table:: Earlier layouts timed again with the current SDC, ``make pnr-check TIMING_SDC=syn/constraint.sdc``
   :header-rows: 1

   * - Block, commit of the layout
     - Setup WC / BC
     - Hold WC / BC, earlier SDC
     - Hold WC / BC, current SDC
   * - ``tri_vec_regfile``, ``WIDTH 64``, 1645b2e
     - 815.5 / 1264.3, unchanged
     - 117.9 / 24.7
     - 80.4 / 15.3
   * - ``tri_net_rsp_link``, d54b36d (earlier layout below)
     - 957.3 / 1412.4, unchanged
     - 88.3 / 28.6
     - 98.9 / 49.6

Earlier layouts
~~~~~~~~~~~~~~~

These layouts were replaced by those above. They stay here because they explain the hold margin,
because their routed netlists were simulated (Gate-level simulation), or because they were made with
the earlier constraints. Each has no unrouted net and no router violation.

.. list-table:: Earlier layouts, ``make pnr BLOCK=<top>``
   :header-rows: 1

   * - Block and attempt
     - Commit, port delays, hold margin
     - Cells
     - Setup WC / BC
     - Hold WC / BC
     - Result
     - Wall time
   * - ``tri_sync``, attempt 1
     - not recorded, earlier, no margin
     - 12,714
     - 851.2 / 1350.7
     - 65.7 / -5.5
     - miss, hold at BC
     - 1 h 18 min
   * - ``tri_sync``, attempt 2
     - not recorded, earlier, 20 ps
     - 12,749
     - 843.6 / 1347.4
     - 67.6 / 0.6
     - met
     - 33 min
   * - ``tri_axi``, attempt 1
     - not recorded, earlier, no margin
     - 14,250
     - 1466.8 / 1649.4
     - 30.7 / -4.2
     - miss, hold at BC
     - 35 min of steps
   * - ``tri_axi``, attempt 2
     - not recorded, earlier, 20 ps
     - 14,783
     - 1462.8 / 1647.6
     - 49.5 / -2.3
     - miss, hold at BC
     - 30 min
   * - ``tri_axi``, attempt 3
     - not recorded, earlier, 50 ps
     - 16,897
     - 1464.2 / 1641.3
     - 82.2 / 28.2
     - met
     - 1 h 3 min of router, killed, then resumed
   * - ``tri_sysnode_regbus``
     - not recorded, earlier
     - 2347
     - 1269.6 / 1561.9
     - 86.6 / 9.3
     - met
     - 8 min
   * - ``tri_sysnode_host``, before the per-word lanes
     - not recorded, earlier
     - 8958
     - 1031.3 / 1426.3
     - 51.8 / 1.4
     - met
     - 19 min
   * - ``tri_sysnode_host``
     - 4893032, earlier
     - 12,821
     - 1087.9 / 1634.7
     - 66.3 / 28.5
     - met, netlist of the ``make gate-top`` runs
     - 12 min
   * - ``tri_sysnode_hostrsp``
     - not recorded, earlier
     - 17,845
     - 1180.7 / 1586.3
     - 52.0 / 2.6
     - met
     - 32 min
   * - ``tri_ctrl``, ``PERF_HARTS 8``, attempt 1
     - 43288f4, earlier, 50 ps
     - 38,740
     - 567.5 / 1164.0
     - 125.7 / 36.0
     - met
     - 40 min
   * - ``tri_vec_perm``, attempt 1
     - b30fbea, earlier, 50 ps
     - 34,592
     - 1189.8 / 1818.7
     - 99.9 / 38.0
     - met
     - 33 min
   * - ``tri_net_rsp_link``
     - d54b36d, earlier, 50 ps
     - 13,974
     - 957.3 / 1412.4
     - 88.3 / 28.6
     - met
     - 20 min
   * - ``tri_bank``, before the debug marker
     - d8cf465, current, 50 ps
     - 5039
     - 928.2 / 1715.3
     - 53.0 / 25.4
     - met
     - 12 min
   * - ``tri_bank``, before ``BANK_ID`` was removed
     - not recorded, earlier, no margin
     - 5108 and 2 RAMs
     - 1019.5 / 1641.1
     - 11.4 / 15.2
     - met
     - 1 h 50 min
   * - ``tri_core``, release RTL
     - fbadc3e, current, 50 ps
     - 55,790
     - 426.7 / 1401.1
     - 62.5 / 43.5
     - met
     - 84 min
   * - ``tri_core`` with debug mode, triggers and the check report, before the credit change
     - ad264ce, current, 50 ps
     - 61,655
     - 378.3 / 1383.3
     - 61.4 / 39.7
     - met
     - 1 h 46 min
   * - ``tri_core`` with debug mode and triggers, before the check report
     - 4b5f2cc, current, 50 ps
     - 61,253
     - 197.1 / 1447.7
     - 86.2 / 41.2
     - met
     - 3 h 29 min of steps, 48 min of them in the killed router
   * - ``tri_vlsu``, release RTL, attempt 2 at 30 % use
     - 4ed3004, current, 50 ps
     - 52,725
     - 580.6 / 1615.8
     - 69.1 / 38.6
     - met
     - 2 h 8 min
   * - ``tri_vlsu`` with the check walker that followed the sequencer, at 30 % use
     - d61c167, current, 50 ps
     - 55,358
     - 426.2 / 1691.6
     - 57.1 / 41.4
     - met
     - 3 h 13 min
   * - ``tri_vlsu`` with the issue after the hand-over, at 30 % use, with a 32 GB swap file
     - e12a1ad, current, 50 ps
     - 65,349
     - 296.2 / 1535.3
     - 71.9 / 38.0
     - met
     - 3 h 6 min
   * - ``tri_vlsu`` with the checks ahead of older accesses, before the issue input, at 30 %
       use
     - 43e8f3b, current, 50 ps
     - 66,700
     - 491.9 / 1693.0
     - 70.3 / 44.4
     - met
     - 2 h 23 min
   * - ``tri_vec_issue`` before the hand-over at queue entry
     - f0a4509, current, 50 ps
     - 16,904
     - 689.1 / 1233.0
     - 79.6 / 47.6
     - met
     - 27 min

Hold at registered outputs
~~~~~~~~~~~~~~~~~~~~~~~~~~

The first layouts of ``tri_sync`` and ``tri_axi``, made without a hold margin, missed hold at
BC on outputs that a register drives through one output buffer:

- ``tri_sync`` failed on 25 outputs by up to 5.5 ps (total -58.0 ps), the 16 bits of
  ``irq_timer``, eight of ``event_pulse`` and one of ``irq_software``. Its clock tree reaches
  these registers 86 ps after the clock port, and clock to output and the buffer add 58 ps, so
  the outputs changed at 144.5 ps against the 150 ps of the earlier minimum output delay. The
  tree was 44 ps shorter than the 130 ps the constraints assumed, and the hold repair after the
  clock tree and after global routing saw no violation.
- ``tri_axi`` failed worst on ``s_axi_rdata[13]`` (-4.2 ps, total -211.5 ps over the read data,
  write data and response outputs), driven by ``slave.r_slice.m_data[16]`` with the clock at the
  register 86.9 ps after the clock port. Setup was met on the combinational path from
  ``s_dma_ar_valid[0]`` through the read address arbiter to ``s_dma_ar_ready[1]``. The run was
  stopped once in the router by a restart of the build machine and resumed with
  ``make pnr-resume`` on five threads.

``syn/config.mk`` then set ``HOLD_SLACK_MARGIN`` to 20 ps, and both blocks were laid out again
from the same source. ``tri_sync`` met with 0.6 ps on the timer outputs, after the repair after
global routing inserted 35 hold buffers. ``tri_axi`` still missed by 2.3 ps on
``m_axi_wdata[80]`` (total -36.9 ps), driven by ``master.w_slice.m_data[97]`` with the clock
87.0 ps after the clock port. Its repairs inserted 1,165 and then 154 hold buffers and both
ended with 20.0 ps in their estimate, so detailed routing and extraction took about 22 ps from
these outputs. With the margin at 50 ps, the third ``tri_axi`` met every check, with about
30 ps on the same registered outputs at BC. Its router was killed once when the build machine
ran out of memory, and the run was resumed from global routing with ``make pnr-resume``.

``tri_sync`` was laid out a third time on 5de7398, ``tri_bank`` a second time on d8cf465 and
``tri_axi`` a fourth time on c4f1f76, each with the current constraints and the 50 ps margin.
The fourth ``tri_axi`` keeps 43.8 ps of hold at BC, worst from ``master.w_slice.m_data[94]`` to
the output ``m_axi_wdata[77]``, on the same registered outputs as attempt 2.
Blocks laid out after the third ``tri_axi`` used 50 ps, apart from the three network units of
the Settings.

Routed bank
~~~~~~~~~~~

The bank was laid out again on d8cf465 with the current constraints, after its ports had
changed (the hart and tile numbers became ports in fa19e83). The flow inserted 83 hold buffers
after the clock tree and 39 after global routing. The worst setup path at WC now runs from the
input ``s_req[54]`` into the write FIFO's data register (``u_wfifo.data_reg[6]``, 928.2 ps),
and the worst register-to-register path, from ``u_ram.upper_reg`` (which records which RAM
answered the last read) to the same register, keeps 1341.6 ps. The worst path out of a RAM runs
from ``u_ram.u_high`` to the output ``m_rsp[12]`` (1284.8 ps). Hold at BC is tightest from the
input ``ecc_inject_mask[22]`` into ``u_ram.u_low`` (25.4 ps). The clock reaches the bank's
registers of the reported paths 187 to 248 ps after the clock port at WC.

The earlier layout, before ``BANK_ID`` was removed and with the earlier constraints and no hold
margin, inserted 186 hold buffers, and its worst setup path ran from ``u_ram.upper_reg`` through
the SECDED decoder to ``m_rsp[12]`` (1380.5 ps). Its netlists are those of the bank's gate-level
runs below.

Network by its units
~~~~~~~~~~~~~~~~~~~~

The network is laid out by its units, each at the size the cluster uses, because the two-tile
network missed twice (Blocks not laid out). On a chip each link sits beside the tiles it joins.
The first attempts at the units, on commits 76718de and d54b36d with the earlier port delays, met
only with the response link. The request link, register link and system node port stopped in the
hold repair after the clock tree at the repair's buffer limit (``RSZ-0060``), the request link at
+8.0 ps and the register link at +3.0 ps on every endpoint, short of the 50 ps margin, and the
port at -13.0 ps on its outputs and behind its inputs. With the current port delays and a 20 ps
margin for those three, all four units met, with 86, 83 and 487 hold buffers in the request
link, register link and port and 19 in the response link.

Vector unit, core and reduced blocks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tri_vec`` is laid out by its large submodules. ``tri_vec_alu_seq`` (the ALU's sequencer with
its SIMD and fixed-point units, 48,241 cells in the first cluster netlist) and ``tri_vec_md_seq``
(the multiply and divide sequencer, 48,553 there) were laid out whole at their default sizes,
``tri_vec_perm`` at its default size and ``tri_vec_regfile`` at ``WIDTH`` 64. The logic of the
vector unit's own level (queue, issue, tags, scoreboard and core responses) is the unit
``tri_vec_issue``, with its own file list ``rtl/vec/tri_vec_issue.f`` for a layout alone.
``tri_vec`` itself only connects the units, and its trace module ``tri_vec_trace`` drives
nothing but monitor wires, so synthesis removes it. The DMA is split the same way into its two
channels and ``tri_dma_ctrl`` (``rtl/sys/tri_dma_ctrl.f``). Neither unit has been laid out
yet (Blocks not laid out).

``tri_core`` was laid out whole on commit ac7e9fc, with debug mode, triggers, the check report
that carries a vector access's fault, and vector loads and stores that take no dispatch
credit. Its worst setup path at WC, into the exception value register of execute, keeps
320.8 ps after routing, against 964.2 ps in the synthesis of the same RTL. The layout of
ad264ce, before the credit change, kept 378.3 ps, that before the check report, on 4b5f2cc
(Earlier layouts), 197.1 ps, and that of the release RTL on fbadc3e 426.7 ps. ``tri_vlsu`` was laid out whole on commit 43e8f3b, with the checks ahead of older
accesses, at 30 % use like its earlier layouts, and again on e12a1ad with the issue input,
whose RTL is that of the current tree. Its 65,349 cells are above the 60,000 of a unit, and
its detailed router reached 23.3 GB, so it ran with a 32 GB swap file on the build machine,
keeping 296.2 ps of setup slack at WC. The block was then laid out at 38 % use without swap,
with nothing else of size on the machine (Layout list), on the RTL of the current tree. It
keeps 396.5 ps at WC on a path from the address walker's element register ``s_elem_reg`` into
the store data copies of ``u_operand``, against 491.9 ps on 43e8f3b and 426.2 ps in the layout
with the check walker that followed the sequencer (d61c167, Earlier layouts). ``tri_vec_issue``, the level
of ``tri_vec`` above its laid-out units, was laid out again on ac7e9fc with the hand-over at
queue entry and eight queue entries. ``tri_ctrl`` was laid out at ``PERF_HARTS`` 8 and keeps
the whole of the block but half of its counters.

The debug module ``tri_dbg``, the register path ``tri_sysnode_regbus`` with the debug block, and
``tri_axi`` with the system bus port were laid out whole after the debug work, on the commits the
table gives, whose RTL of these units is that of the current tree. So was ``tri_dma_ctrl``, the
level of ``tri_dma`` above its two channels, whose core is sized for its 1,606 pins.

.. list-table:: Detailed router, from the ``make pnr`` runs of the tables above
   :header-rows: 1

   * - Block
     - Router time, threads
     - Peak memory
     - Violations after each pass
   * - ``tri_bank``
     - 7 min 24 s, 6, beside a CI run pinned to two other CPUs and simulations on two more
     - 6.4 GB
     - 1321, then 193, 140, 8, 0 and 0
   * - ``tri_sync``, attempt 1
     - 1 h 3 min, 2
     - not read
     - 4017 after the first, 0 after the seventh
   * - ``tri_axi``, attempt 1
     - 24 min, 2, then 5 after the restart
     - not read
     - 2689 after the first, 0 after the seventh
   * - ``tri_axi``, attempt 4
     - 6 min 36 s, 6, beside a CI run pinned to the other two CPUs
     - 6.1 GB
     - 2,666, then 279, 115 and 0
   * - ``tri_ctrl``, ``PERF_HARTS 8``, attempt 1
     - 23 min, 7
     - 14.9 GB
     - not read
   * - ``tri_ctrl``, ``PERF_HARTS 8``, attempt 2
     - 34 min 58 s, 6, beside a CI run pinned to the other two CPUs
     - 13.6 GB
     - 12,664, then 1,957, 1,569, 38, 4, 4 and 0
   * - ``tri_vec_perm``, attempt 1
     - 22 min, 7
     - 12.9 GB
     - not read
   * - ``tri_vec_perm``, attempt 3
     - 27 min 47 s, 6, beside a CI run pinned to the other two CPUs for its first half
     - 12.1 GB
     - 12,623, then 2,304, 1,927, 43, 4, 4 and 0
   * - ``tri_vec_regfile``, ``WIDTH 64``, attempt 2
     - 1 h 37 min, 6, beside simulation and synthesis jobs
     - 14.2 GB
     - 24,145, then 5,660, 5,534, 147, 5 and 0
   * - ``tri_vec_alu_seq``
     - 39 min 47 s, 6
     - 12.7 GB
     - 18,934 after the first, then 0
   * - ``tri_vec_md_seq``
     - 28 min 43 s, 6
     - 15.1 GB
     - 13,381 after the first, then 0
   * - ``tri_core``, release RTL (fbadc3e)
     - 44 min 25 s, 6, beside a CI run pinned to the other two CPUs
     - 18.3 GB
     - 19,754 after the first, then 0
   * - ``tri_core`` with credit-free vector loads and stores (ac7e9fc)
     - 51 min, 5, beside a CI run pinned to two CPUs, a gate-level build and top-level and
       unit suites
     - 19.2 GB (19,206.42 MB)
     - 21,001, then 3,940, 3,317, 115, 4, 2 and 0
   * - ``tri_core`` with the check report (ad264ce)
     - 1 h 16 min, 4, beside two layouts' earlier steps, top-level simulations and cluster
       testbench builds
     - 18.9 GB (18,856,320 KiB)
     - 21,158, then 3,863, 3,185, 151, 9 and 0
   * - ``tri_core`` with debug (4b5f2cc), after the restart
     - 1 h 52 min, 6, beside a CI run pinned to the other two CPUs and cluster testbench builds,
       with the machine in swap
     - 19.8 GB
     - 20,600, then 3,764, 3,005, 85, 5, 5 and 0
   * - ``tri_vlsu`` at 38 % use (RTL of 41ac142)
     - 3 h 24 min, 6, alone after a start beside a CI run, with ``MALLOC_MMAP_THRESHOLD_`` and
       ``MALLOC_ARENA_MAX`` set
     - 22,230 MB by the router's own count, 22.8 GB (22,763,516 KiB) for the step
     - 37,349, then 14,152, 13,051, 1,994, 635, 226, 52, 24, 15, 15, 7, 7 and 0
   * - ``tri_vlsu`` with the issue after the hand-over (e12a1ad)
     - 2 h 4 min, 5, beside top-level and unit simulations, synthesis runs and mutant proofs,
       with a 32 GB swap file
     - 23.3 GB (23,259.71 MB)
     - 39,413, then 14,850, 14,273, 2,560, 979, 493, 333, 230, 148, 107, 99, 52, 38, 17, 7,
       7, 1, 1, 1 and 0
   * - ``tri_vlsu`` with the checks ahead of older accesses (43e8f3b)
     - 1 h 47 min, 6, beside two gate-level builds, a CI run pinned to two CPUs and the long
       load-store suite, with the machine in swap
     - 23.4 GB (23,389,136 KiB)
     - 39,028, then 15,674, 15,587, 2,567, 875, 255, 132, 64, 34, 33, 20, 11, 11 and 0
   * - ``tri_vlsu`` with the check walker (d61c167)
     - 2 h 22 min, 6, beside simulations and two gate-level builds, with the machine in swap
     - 21.9 GB
     - 37,309, then 14,626, 13,791, 2,284, 753, 379, 212, 127, 47, 40, 5, 5 and 0
   * - ``tri_vlsu``, release RTL, attempt 2
     - 1 h 42 min, 6, beside simulations on two other CPUs
     - 23.4 GB
     - 34,945, then 14,021, 13,678, 2,422, 687, 336, 210, 123, 64, 25, 15, 11, 3, 3, 1, 1 and 0
   * - ``tri_dma_chan``
     - 32 min 17 s, 6, beside a CI run pinned to two other CPUs and simulations on two more
     - 12.5 GB
     - 9513, then 1265, 788, 13, 2, 2 and 0
   * - ``tri_dma_ctrl``
     - 2 min 24 s, 4, beside four unit synthesis runs
     - 2.7 GB
     - 870, then 68, 21 and 0
   * - ``tri_vec_issue`` with the hand-over at queue entry (ac7e9fc)
     - 18 min, 5, beside a gate-level build, a CI run pinned to two CPUs and a layout's
       synthesis
     - 7.8 GB
     - 7,452, then 1,260, 1,004, 14 and 0
   * - ``tri_vec_issue`` before it (f0a4509)
     - 19 min 18 s, 4, beside a gate-level build on three other CPUs
     - 6.6 GB
     - 6,769, then 1,407, 1,092, 8 and 0
   * - ``tri_tilexbar``, ``TILES 2``
     - 57 min 57 s, 6, with no other job of size running
     - 23.7 GB
     - 24,337, then 5,115, 4,434, 303, 19 and 0

The first attempt of ``tri_vec_regfile`` at ``WIDTH`` 64, on commit fc2d8bb, was stopped for
time in the router's second pass.

Blocks not laid out
~~~~~~~~~~~~~~~~~~~

The blocks below have no routed result. Only one layout or cluster synthesis runs at a time on
the build machine, and the open rows wait for it.

.. list-table:: Blocks not laid out or missed
   :header-rows: 1

   * - Block
     - Size
     - Attempts and best figures
     - State
   * - ``tri_net``
     - ``TILES 2``, 41,576 cells after synthesis
     - Attempt 1 stopped at pin placement. Its 6,122 pins need a die perimeter of 588 um, and
       at 40 % use the die had 479 um (4,924 pin positions). Attempt 2, on commit 7a7a84c at
       20 % use (a die of 167.0 x 167.0 um), placed the pins and the cells and stopped in the
       hold repair after the clock tree. 4,858 endpoints missed hold by up to 281.2 ps (total
       -500,252 ps), worst at registers that take an input port directly, such as
       ``quad_first_reg``, against the 150 ps minimum input delay of the earlier constraints.
       The tree had six buffer levels with an average wire of 264 um to each of its 5,292
       sinks. After 9,408 hold buffers the repair stopped at the buffer limit (``RSZ-0060``)
       with -228.5 ps left
     - missed after two attempts, no routed figures. Laid out by its units instead
   * - ``tri_icache``
     - default, 50,291 cells after synthesis
     - Attempt 1 (commit not recorded) at 40 % use placed 52,876 instances at 41 % and was
       stopped for time in the router's second pass. The first pass took 24 min 48 s on six
       threads with a peak of 16.7 GB and left 18,876 violations
     - stopped. Attempt 2 at 30 % use met (Routed blocks)
   * - ``tri_vlsu``
     - default, 51,754 cells after synthesis
     - Attempt 1, on commit 47ba5b7, placed at 42 % use in a core of 16,531 um\ :sup:`2` and
       routed globally without overflow (24 % of the routing resources). The router's first
       pass took 14 min 8 s on six threads with a peak of 19.7 GB and left 37,355
       violations. Fourteen more passes brought them to 16,010, 1,086 after the fourth, 294
       after the seventh, and 103, 100 and 99 after the last three, which ran on about one
       thread for three to ten minutes each. The run was stopped after 95 min in the router
     - stopped. Attempt 2 at 30 % use met (Earlier layouts), and so did every later layout at
       30 % use
   * - ``tri_core`` with debug mode and triggers
     - default, 62,007 cells after synthesis on 0573c90 (61,564 on 0ea82ce)
     - The run on 0573c90 placed the block, built the clock tree and routed it globally. Its
       detailed router was killed by the kernel for memory at 11.5 GB, while eight cluster
       testbench builds and simulations shared the machine, so it gives no figure and is not
       counted as an attempt. Runs on 0ea82ce and 6ce253f, whose core RTL is the same, were
       stopped for time, the first in the detailed router's pin access and the second in
       synthesis, and are not counted either
     - met on 4b5f2cc and ad264ce (Earlier layouts), and on ac7e9fc (Routed blocks)
   * - ``tri_dma`` level above its channels
     - the level that joins the two channels (register file, interrupts, read burst limit,
       quad arbitration and write burst order), 67,875 cells and 8 macros for the whole block
       in the cluster netlist
     - The channel ``tri_dma_chan``, of which the block holds two that differ only in a
       source constant, met on 1ce45ff, and the level's own logic, the unit ``tri_dma_ctrl``,
       met on f0a4509 (Routed blocks)
     - met by its units
   * - ``tri_vec`` top level
     - the level that joins its laid-out submodules, now the unit ``tri_vec_issue`` (20,732
       cells after synthesis on 7f4cae0, +1075.6 / +1456.8 ps of setup at WC / BC)
     - ``tri_vec_issue`` met on ac7e9fc (Routed blocks)
     - met by its units
   * - ``tri_tilexbar`` with the debug marker
     - ``TILES 2``, 62,854 cells after synthesis
     - laid out at 38 % use on the settings of ebef2f3 through global routing (4,825 pins on
       5,972 positions). The detailed router was not run, because it cannot run beside that of
       ``tri_vlsu`` on the build machine and time ran out. The layout before the marker, at
       30 % use on aba3ffe, met (Routed blocks) with a router peak of 23.7 GB
     - no met result on the current RTL, so ``make pnr`` fails until it is routed
   * - ``tri_tile``, ``tri_cluster``
     - whole
     - none
     - not laid out whole, far above a unit layout (1,482,451 and 6,347,118 cells). Laid out by
       their units (Layout list)

Gate-level simulation
---------------------

Two kinds of gate-level run check the netlists outside CI. ``make xstart`` starts one routed
block from X on its own, and ``make gate-top`` runs top-level cases with part of the cluster
replaced by a netlist.

X start
~~~~~~~

``make xstart BLOCK=<top>`` starts the routed netlist (``6_final.v``) of a block from X in Icarus,
with the platform's cell models and the RAM models of ``rtl/sim``. ``dv/gate/xstart.py``
writes the testbench from the ports of the netlist. Every input but ``clk`` and ``rst_n`` is X
during the eight reset cycles, as the neighbouring blocks start from X as well, and 0
afterwards, so only the reset can make the outputs known. Each checked output is sampled in
every one of the 32 cycles after reset, 1 ns after the falling edge at which the inputs change,
and one X or Z bit fails the run.

Every output is checked unless it is payload, which may stay unknown until a transfer loads
it, so a control output is checked whatever its name. The script takes as payload:

- an output whose name ends in a field word, alone or after an AXI channel letter (``addr``,
  ``data`` with or without a digit, ``strb``, ``id``, ``len``, ``size``, ``burst``, ``lock``,
  ``cache``, ``prot``, ``last``, ``resp``), or in ``be``, ``tag``, ``mask``, ``instr``,
  ``op``, ``dest``, ``dst``, ``src`` or ``index``, or an ``err`` or ``decerr`` after ``rsp``,
  ``r``, ``b`` or ``fetch``
- a request or response bus beside its own valid (``m_rsp`` and ``m_rsp_valid``)
- the outputs of a per-block list in the script, each entry with the valid or strobe that
  qualifies it (the hart of a ``tri_dbg`` command, the decoded head instruction of
  ``tri_vec_issue``)

A name that contains ``valid``, ``ready``, ``credit``, ``irq``, ``drained``, ``enable``,
``inject``, ``corrected``, ``uncorrectable``, ``pulse``, ``region_cfg``, ``boot_addr``,
``pmp`` or ``mtime`` is always checked, even where it ends in a field word (``boot_addr``,
``pmp_addr``, ``ecc_inject_mask``). The run prints the checked outputs and every excluded one
with its reason. A port declaration the script cannot read, a port of the module header
without a declaration, a list entry that is not an output of the block, and an empty set of
checked outputs fail the run. ``XSTART_NETLIST`` names another netlist (the synthesized one,
for example), and ``XSTART_OUTPUTS`` a pattern of the outputs to check instead, for a block
whose outputs are all register state.

``tri_port_gate`` and ``tri_xbar_core_map`` have no clock or reset and their outputs follow
their inputs, so ``make xstart``, which needs ``clk`` and ``rst_n``, stops on them and has no row
for them.

The rows that name a commit of the script ran with this selection. The others ran when it
checked only the outputs whose names contained one of the words above, and their second column
lists those outputs. That selection missed control outputs with other names, for example the
halt, resume, stop, reset and command strobes of ``tri_dbg`` and ``fence_i``, ``perf_event``
and the debug state outputs of ``tri_core``, so those rows say nothing about them.

.. list-table:: X start, ``make xstart BLOCK=<top>``
   :header-rows: 1

   * - Block and netlist
     - Outputs checked
     - Result
   * - ``tri_dbg``, routed netlist of a layout of f964ad6 (``XSTART_NETLIST``), script of
       9e48db7
     - ``m_dbg_halt_req``, ``m_dbg_resume_req``, ``m_dbg_reset_halt``, ``m_dbg_stop``,
       ``m_dbg_hart_reset``, ``m_dbg_cache_inval``, ``m_dbg_cmd_start``, ``m_dbg_cmd_abort``,
       ``m_dbg_fetch_valid``, ``m_sba_ar_valid``, ``m_sba_aw_valid``
     - pass
   * - ``tri_axi``, routed netlist of a layout of f964ad6, script of 9e48db7
     - the 22 valid and ready outputs of its AXI, DMA, system bus, refill and host ports
     - pass
   * - ``tri_sysnode_regbus``, routed netlist of a layout of f964ad6, script of 9e48db7
     - ``s_sysreg_req_ready``, ``m_sysreg_rsp_valid``, ``s_host_req_ready``,
       ``m_host_rsp_valid``, ``m_reg_ctrl_valid``, ``m_reg_sync_valid``, ``m_reg_dma_valid``,
       ``m_reg_dbg_valid``
     - pass
   * - ``tri_bank`` with the debug marker, routed netlist of the layout of fe66144, script of
       fe66144
     - ``s_req_ready``, ``m_rsp_valid``, ``ecc_inject_done``, ``ecc_corrected``,
       ``ecc_uncorrectable``
     - pass
   * - ``tri_tile_dbg``, routed netlist of the layout of d9f67bc, script of d9f67bc
     - the 18 outputs but ``m_dbg_fetch_addr`` (payload)
     - pass
   * - ``tri_rst_sync``, routed netlist of the layout of dec7445, script of dec7445
     - ``rst_n_sync``, ``port_rst_n``
     - pass
   * - ``tri_vlsu``, routed netlist of the layout at 38 % use (RTL of 41ac142), script of
       41ac142
     - ``buserr_valid``, ``m_check_valid``, ``m_done``, ``m_done_valid``, ``m_mem_req_valid``,
       ``m_probe_done``, ``m_range_valid``, ``m_rd_valid``, ``m_wr_valid``, ``s_req_ready``
     - pass
   * - ``tri_vlsu``, routed netlist of the layout of e12a1ad, script of ac7e9fc
     - ``buserr_valid``, ``m_check_valid``, ``m_done``, ``m_done_valid``, ``m_mem_req_valid``,
       ``m_probe_done``, ``m_range_valid``, ``m_rd_valid``, ``m_wr_valid``, ``s_req_ready``
     - pass
   * - ``tri_vlsu``, routed netlist of the layout of 43e8f3b, script of 43e8f3b
     - ``buserr_valid``, ``m_check_valid``, ``m_done``, ``m_done_valid``, ``m_mem_req_valid``,
       ``m_probe_done``, ``m_range_valid``, ``m_rd_valid``, ``m_wr_valid``, ``s_req_ready``
     - pass
   * - ``tri_vlsu``, routed netlist of the layout of d61c167, script of 9e48db7
     - ``buserr_valid``, ``m_clean_valid``, ``m_done``, ``m_done_valid``, ``m_mem_req_valid``,
       ``m_probe_done``, ``m_range_valid``, ``m_rd_valid``, ``m_wr_valid``, ``s_req_ready``
     - pass
   * - ``tri_core``, routed netlist of the layout of ac7e9fc, script of ac7e9fc
     - ``m_fetch_req_valid``, ``fence_i``, ``m_data_req_valid``, ``perf_event``,
       ``buserr_valid``, ``m_vec_req_valid``, ``m_vec_probe_valid``, ``pmp_cfg``, ``pmp_addr``,
       ``pmp_machine``, ``dbg_halted``, ``dbg_running``, ``dbg_stopped``, ``dbg_resume_ack``,
       ``dbg_done_valid``, ``dbg_fetch_valid``
     - pass
   * - ``tri_core``, routed netlist of the layout of ad264ce, script of 39ed1e5
     - ``m_fetch_req_valid``, ``fence_i``, ``m_data_req_valid``, ``perf_event``,
       ``buserr_valid``, ``m_vec_req_valid``, ``m_vec_probe_valid``, ``pmp_cfg``, ``pmp_addr``,
       ``pmp_machine``, ``dbg_halted``, ``dbg_running``, ``dbg_stopped``, ``dbg_resume_ack``,
       ``dbg_done_valid``, ``dbg_fetch_valid``
     - pass
   * - ``tri_core``, routed netlist of the layout of 4b5f2cc, script of 9e48db7
     - ``m_fetch_req_valid``, ``fence_i``, ``m_data_req_valid``, ``perf_event``,
       ``buserr_valid``, ``m_vec_req_valid``, ``m_vec_probe_valid``, ``pmp_cfg``, ``pmp_addr``,
       ``pmp_machine``, ``dbg_halted``, ``dbg_running``, ``dbg_stopped``, ``dbg_resume_ack``,
       ``dbg_done_valid``, ``dbg_fetch_valid``
     - pass
   * - ``tri_core``, synthesized on 84f2215, script of 9e48db7
     - ``m_fetch_req_valid``, ``fence_i``, ``m_data_req_valid``, ``perf_event``,
       ``buserr_valid``, ``m_vec_req_valid``, ``m_vec_probe_valid``, ``pmp_cfg``, ``pmp_addr``,
       ``pmp_machine``, ``dbg_halted``, ``dbg_running``, ``dbg_stopped``, ``dbg_resume_ack``,
       ``dbg_done_valid``, ``dbg_fetch_valid``
     - pass
   * - ``tri_dbg``, synthesized (``1_2_yosys.v``, ``XSTART_NETLIST``) on f964ad6, script of
       9e48db7
     - ``m_dbg_halt_req``, ``m_dbg_resume_req``, ``m_dbg_reset_halt``, ``m_dbg_stop``,
       ``m_dbg_hart_reset``, ``m_dbg_cache_inval``, ``m_dbg_cmd_start``, ``m_dbg_cmd_abort``,
       ``m_dbg_fetch_valid``, ``m_sba_ar_valid``, ``m_sba_aw_valid``
     - pass
   * - ``tri_sysnode_regbus``, synthesized on f964ad6, script of 9e48db7
     - ``s_sysreg_req_ready``, ``m_sysreg_rsp_valid``, ``s_host_req_ready``,
       ``m_host_rsp_valid``, ``m_reg_ctrl_valid``, ``m_reg_sync_valid``, ``m_reg_dma_valid``,
       ``m_reg_dbg_valid``
     - pass
   * - ``tri_bank``, synthesized (``1_2_yosys.v``, ``XSTART_NETLIST``) and routed netlists of
       the earlier layout, and the routed netlist of d8cf465
     - ``s_req_ready``, ``m_rsp_valid``, ``ecc_inject_done``, ``ecc_corrected``,
       ``ecc_uncorrectable``
     - pass
   * - ``tri_sync``, attempts 1, 2 and 3 (5de7398)
     - ``event_pulse``, ``irq_software``, ``irq_timer``, ``mtime``
     - pass
   * - ``tri_axi``, attempts 1 to 4 (c4f1f76)
     - the 18 valid and ready outputs of its AXI, DMA, refill and host ports
     - pass
   * - ``tri_sysnode_regbus``, earlier and 9e4963c layouts
     - ``m_host_rsp_valid``, ``m_reg_ctrl_valid``, ``m_reg_dma_valid``, ``m_reg_sync_valid``,
       ``s_host_req_ready``, ``m_sysreg_rsp_valid``, ``s_sysreg_req_ready``
     - pass
   * - ``tri_sysnode_host``, all three layouts
     - ``m_reg_req_valid``, ``s_dma_quad_ready``, ``s_host_req_ready``, ``m_sys_req_valid``
     - pass
   * - ``tri_sysnode_hostrsp``, earlier and 9e4963c layouts
     - ``s_host_rsp_valid``, ``bank_drained``
     - pass
   * - ``tri_ctrl`` at ``PERF_HARTS`` 8, 43288f4 and aba3ffe
     - ``irq_host_err``, ``boot_addr``, ``ecc_inject_arm``, ``ecc_inject_mask``,
       ``fetch_enable``, ``region_cfg``
     - pass
   * - ``tri_vec_perm``, b30fbea and c4f1f76
     - ``m_rd_valid``, ``m_scalar_valid``, ``m_wr_valid``, ``s_ready``
     - pass
   * - ``tri_vec_regfile`` at ``WIDTH`` 64, 1645b2e, ``XSTART_OUTPUTS=.``
     - every output, ``rd_data``, ``v0``, ``state``
     - pass
   * - ``tri_net_rsp_link``, d54b36d, also with ``XSTART_OUTPUTS='valid|release|count|overflow'``
     - ``m_lane_valid``, and with the pattern ``bulk_release``, ``scalar_count``,
       ``bulk_count``, ``scalar_overflow``, ``bulk_overflow`` as well
     - pass
   * - ``tri_net_rsp_link``, d3667d7
     - ``m_lane_valid``
     - pass
   * - ``tri_net_req_link``, cad51f5
     - ``egress_credit_count``, ``ingress_credit_count``, ``m_lane_valid``
     - pass
   * - ``tri_net_reg_link``, cad51f5
     - ``m_req_valid``, ``m_rsp_valid``, ``s_req_ready``
     - pass
   * - ``tri_net_sys_port``, d3667d7
     - ``m_credit``, ``m_quad_valid``, ``m_rsp_valid``
     - pass
   * - ``tri_vec_alu_seq``, cad51f5, and ``tri_vec_md_seq``, 9e4963c
     - ``done_valid``, ``s_ready``, ``wr_valid`` of each
     - pass
   * - ``tri_core``, fbadc3e
     - ``buserr_valid``, ``m_data_req_valid``, ``m_fetch_req_valid``, ``m_vec_probe_valid``,
       ``m_vec_req_valid``
     - pass
   * - ``tri_icache``, 9a21194
     - ``m_refill_req_valid``, ``s_fetch_req_ready``, ``s_fetch_rsp_valid``
     - pass
   * - ``tri_vlsu``, 4ed3004
     - ``buserr_valid``, ``m_clean_valid``, ``m_done_valid``, ``m_mem_req_valid``,
       ``m_range_valid``, ``m_rd_valid``, ``m_wr_valid``, ``s_req_ready``
     - pass
   * - ``tri_dma_chan``, 1ce45ff
     - ``done_pulse``, ``error_pulse``, ``m_ar_valid``, ``m_aw_valid``, ``m_quad_valid``,
       ``m_w_valid``, ``m_quad_lane_valid``
     - pass
   * - ``tri_tilexbar`` at ``TILES`` 2, aba3ffe
     - ``m_bank_req_valid``, ``m_net_credit``, ``m_net_req_valid``, ``m_net_rsp_valid``,
       ``m_quad_credit``, ``m_reg_req_valid``, ``s_core_req_ready``, ``s_core_rsp_valid``,
       ``s_vlsu_req_ready``, ``s_vlsu_rsp_valid``
     - pass
   * - ``tri_dma_ctrl``, f0a4509
     - ``irq_dma``, ``irq_host_dma``, ``m_ar_valid``, ``m_aw_valid``, ``m_quad_lane_valid``,
       ``m_quad_valid``, ``m_w_valid``, ``s_ch_ar_ready``, ``s_ch_aw_ready``,
       ``s_ch_quad_ready``, ``s_ch_w_ready``
     - pass
   * - ``tri_vec_issue``, routed netlist of the layout of ac7e9fc, script of ac7e9fc
     - ``alu_sb_ok``, ``m_alu_valid``, ``m_md_valid``, ``m_perm_valid``, ``m_vlsu_issue``,
       ``m_vlsu_req_valid``, ``md_sb_ok``, ``perm_rd_grant``, ``perm_wr_grant``,
       ``s_vec_credit``, ``s_vec_idle``, ``s_vec_rsp_valid``, ``s_vec_sat``,
       ``s_vlsu_rd_grant``, ``s_vlsu_wr_grant``, ``trace_done_valid``
     - pass
   * - ``tri_vec_issue``, f0a4509
     - ``m_alu_valid``, ``m_md_valid``, ``m_perm_valid``, ``m_vlsu_req_valid``,
       ``s_vec_credit``, ``s_vec_rsp_valid``, ``trace_done_valid``
     - pass

The layouts of ``tri_dbg``, ``tri_axi`` and ``tri_sysnode_regbus`` on f964ad6, whose sources of
these blocks differ from those of 6134913, 9ece007 and 2ab68b5 only by five added definitions in
``tri_defs.vh``, gave the same cells and slacks as those layouts (Routed blocks). No other
routed netlist has been started from X, and the X start of the cluster netlist was not tried,
because its 6.3 million cells would not fit beside the flow's jobs. The routed netlists
pass with the flow's hold buffers and resized cells in place, and the first layouts of
``tri_sync`` and ``tri_axi`` pass although they miss hold, because the simulation has no delays.
Icarus does not support three ``ifnone`` timing paths of the flip-flop models and warns about
them, which does not change the result for the same reason. The outputs of the register file
are the contents of its registers, and every register is reset, so all of them are checked
there.

The first version of the testbench sampled the outputs at the falling edge itself, in the same
time step as the input change. It failed the routed ``tri_axi`` in the first cycle on
``s_dma_ar_ready``, which the arbiter drives from the inputs without a register, because the
sample came before the new inputs had propagated. The other netlists of that time passed with
either sampling and were run again with the current one. As a check of the check, the first
version with ``rst_n`` held high from the start failed the synthesized bank netlist with eight
unknown samples, all five outputs in the first cycle and three in the second. The idle inputs
make every output known from the third cycle on, which is why the check starts in the first
cycle after reset. A copy of the ``tri_dbg`` RTL without the reset of ``haltreq_reg``,
synthesized by Yosys alone with its own cell models, passes the earlier selection and fails the
current one on ``m_dbg_halt_req`` in the first cycle after reset.

Top-level test with netlists
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-top`` runs cases of the cluster testbench with part of the cluster replaced by a
netlist. ``dv/gate/flatten.py`` flattens the named netlist module together with its submodules
from the same file through Yosys, clearing the kept-module marks of a hierarchical netlist
first. Each standard cell is replaced by its function from the ASAP7 RVT Liberty files at TT, and
the RAM macros stay as the models in ``rtl/sim``. ``dv/gate/gate_top.py`` then writes the file
list, Verilator builds ``tb_cluster`` in ``build/gate-top``, and the cases run as in
``make test-top``, including the commit comparison with Spike.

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
     - module of the netlist to flatten, in single quotes for an escaped name of a hierarchical
       netlist such as ``'tri_tile$tri_cluster.gen_tile[0].u_tile'``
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
     - top-level cases of ``dv/top.mk``, separated by spaces, which run one after another on the
       same build
   * - ``GATE_SPIKE``
     - 1
     - 0 leaves out the commit comparison with Spike
   * - ``GATE_JOBS``
     - ``nproc``
     - jobs of the Verilator build

The flow adds these rules to those of the testbench:

- Before the build, each flip-flop cell of the netlist is simulated in Icarus against a model
  written from its Liberty ``ff`` group, on random data, clock, clear and preset. A latch or
  state-table cell, or a cell without a function, stops the run. Tap, filler and decap cells are
  dropped.
- The netlist module declares the parameters of the RTL module it replaces and stops the
  simulation at time zero if an instance gives a value other than the one the netlist was
  synthesized with.
- Given a module name, the RTL of that module and of the modules only it instantiates leaves the
  build, and so do their bound checkers and monitors. For ``tri_bank`` these are five bind
  statements on ``tri_bank``, ``tri_bank_resv`` and ``tri_bank_wfifo``.
- Given a path, the parents on the path get generated copies in which a generate ``if`` on the
  loop indexes selects the netlist, named ``tri_gate_netlist``, for the one instance. The other
  instances keep their RTL, checkers and monitors, and the replaced one has none.
- A ``tri_vec`` netlist hands the harts of those vector units to the comparison as
  ``--vector-netlist`` of ``dv/tb/tri_spike.py``. Their commits are compared, their vector
  register writes are not, and a vector write log found for such a hart fails the case.
- A ``tri_core`` netlist hands the harts of those cores to the comparison as
  ``--core-netlist``. Their commits and vector register writes are not compared, and the
  expectation file of the case checks their results. A commit log found for such a hart fails
  the case. The other harts are compared as usual.
- Every case with a Spike comparison also compares the final state that each compared hart's
  program stores (``doc/verification.rst``): x1 to x31, mstatus, mepc, mcause and mtval, and in
  vector programs vtype, vl, vstart, vxsat and v0 to v31. For a hart whose core or vector unit
  is a netlist this is the comparison that replaces the missing log. It catches a wrong final
  value, but not a wrong value that the program overwrites before it ends.
- Each hart left out of a comparison gets one line per case in the case log and the output of
  the target, for example ``gate-top: vec_mem, hart 0: vector register writes of 844
  instructions not compared, vector unit is a netlist``.
- The cases run with ``+verilator+rand+reset+2``, so the netlist's flops start from random
  values rather than zero.
- The build carries no coverage, does not use ccache and leaves out the kernel trace monitors
  (``tri_kernel_trace_mon``), which read signals inside the vector units. Verilator resolves
  those references even for a monitor that its generate condition would drop, and the first
  build without this rule (commit b72107d) stopped on them. A gate-level run given
  ``+kernel_trace`` fails.
- ``dv/gate/measure.py`` records the build's wall and CPU time and its peak memory, summed over
  all processes (sampled once a second) and for the largest process, which is Verilator.

Gate-level runs
~~~~~~~~~~~~~~~

The builds ran beside layouts and other jobs, so their times vary with the load more than with
the netlist. The bank runs used three jobs on the shared eight-core machine and the others two.
The ``tri_core`` and ``tri_vec`` runs on 9a21194 shared it with a layout and a CI run.

.. list-table:: Gate-level runs, ``make gate-top GATE_NETLIST=<netlist> GATE_MODULE=<module> GATE_REPLACES=<module or path> GATE_CASE=<cases>``
   :header-rows: 1

   * - Netlist, commit
     - ``GATE_REPLACES`` / ``GATE_CASE``
     - Build wall / CPU, peak all / Verilator
     - Result
     - Not compared or not covered
   * - routed ``tri_bank`` of d8cf465 (Routed blocks), run on the testbench of e0db52d
     - ``tri_bank`` (all 32 banks) / ``smoke``
     - 9.5 / 16.1 min, 8.07 / 3.37 GB, 279.5 MB of C++
     - PASS, 65 words checked, 1,438 commits of hart 0 and its 35 state words match Spike
     - the bank checkers, in every bank
   * - routed ``tri_bank`` (earlier layout, before ``BANK_ID`` was removed), 13,653 gates and 2 RAMs
       after flattening
     - ``tri_bank`` (all 32 banks) / ``smoke``
     - 17.3 / 32.6 min, 8.51 / 3.31 GB, 268.8 MB of C++
     - PASS, 2,475 cycles, 65 words checked, 889 commits match Spike
     - the bank checkers, in every bank
   * - synthesized ``tri_bank`` of the same layout run, the same gates
     - ``gen_tile[0].u_tile.gen_bank[0].u_bank`` / ``smoke``
     - 13.4 / 24.4 min, 6.40 / 2.02 GB, 231.5 MB of C++
     - PASS, the same
     - the checkers of bank 0
   * - ``tri_dma`` of the first cluster run (commit not recorded), 66,329 cells and 8 macros,
       147,566 gates (7,260 flip-flops)
     - ``tri_dma`` / ``dma_mixed``
     - 18.9 / 28.7 min, 7.12 / 3.00 GB, 254.3 MB of C++
     - PASS, the DMA transfers with 16 harts running, 1,067 words and 601 external words checked,
       worst scalar load or AMO 8 cycles
     - the DMA's lane registers and quad FIFO (96c0027), which came after the netlist
   * - ``tri_net`` of the first cluster run, 220,829 cells, 621,944 gates (20,468 flip-flops)
     - ``tri_net`` / ``amo_add``
     - 26.4 / 37.4 min, 13.18 / 7.87 GB, 344.5 MB of C++
     - PASS, 16 harts x 64 atomic increments of one word across the tiles
     - the aged lane pick (54c11d9) and system node ports (56f24d7), which came after the netlist
   * - routed ``tri_dma_chan`` of 1ce45ff (Routed blocks), run on the RTL and testbench of
       aba3ffe, 70,020 gates (4,231 flip-flops) and 4 register files
     - ``u_sysnode.u_dma.gen_channel[0].u_channel`` / ``dma_mixed dma_hammer dma_err_window
       dma_abort_window dma_abort_held dma_error_held``
     - 12.4 / 19.0 min, 6.48 / 2.57 GB, 251.0 MB of C++
     - PASS all six. ``dma_mixed`` 1,067 words and 601 external words checked, worst scalar load
       or AMO 8 cycles. ``dma_hammer`` 606 and 600 words, worst 32 cycles (bound 40).
       ``dma_err_window`` and ``dma_abort_window`` 256 and 320 external words and 1,088 and
       1,024 words of interrupted descriptors. ``dma_abort_held`` and ``dma_error_held`` worst
       28 cycles
     - the checkers and cover points of channel 0 and of its descriptor, response and staging
       units. Channel 1 and the level above stay RTL with theirs
   * - routed ``tri_sysnode_host``, 4893032, 63 cell types, one flip-flop type
     - ``tri_sysnode_host`` / ``dma_mixed``
     - 8.6 / 13.2 min, 6.30 / 2.60 GB
     - PASS, expectation file met, 101 and 82 read quads on the two channels, worst scalar load or
       AMO 5 cycles (bound 40)
     - no comparison with Spike, as in the RTL runs
   * - the same
     - ``tri_sysnode_host`` / ``dma_hammer``
     - 8.1 / 12.3 min, 6.30 / 2.60 GB
     - PASS, 606 scratchpad and 600 external words checked, 68 rounds of host traffic, worst scalar
       load or AMO 32 cycles (bound 40)
     - no comparison with Spike, as in the RTL runs
   * - synthesized ``tri_core``, 9a21194, testbench of 3ac8462
     - ``gen_tile[0].u_tile.gen_core[0].u_core`` / ``smoke hammer order waw``
     - 18.2 / 25.1 min, 7.07 / 2.90 GB
     - PASS all four. Hart 0 matches Spike on its 35 state words in ``smoke``, ``order`` and
       ``waw``, and on 33 in ``hammer`` (a4 and t2 left out, as for every hart there).
       ``smoke`` 4,351 cycles, 65 words. ``hammer`` 15,424 cycles, 81 words, 20 rounds of host
       traffic, every hart compared by its state only, worst scalar load or AMO of harts 1 to
       15 32 cycles (bound 40). ``order`` 25,675 cycles, 1,024 words, harts 1 to 15 match
       Spike on 10,156 to 10,503 commits each and on their state. ``waw`` harts 5, 10 and 15
       match Spike on 734 commits each and on their state
     - the commits of hart 0 (1,438 in ``smoke``, 10,298 in ``order``, 734 in ``waw``), and the
       commit monitor, core checkers and ``tri_core_mon`` of hart 0
   * - synthesized ``tri_icache``, c959c27, 101,880 gates (6,487 flip-flops) and the RAM model
     - ``gen_tile[0].u_tile.u_icache`` / ``smoke hammer``
     - 12.1 / 16.2 min, 5.91 / 2.53 GB
     - PASS both. ``smoke`` 2,475 cycles, 65 words, 889 commits of hart 0 match Spike. ``hammer``
       9,498 cycles, 81 words, worst scalar load or AMO 32 cycles (bound 40)
     - the checkers of the replaced cache
   * - synthesized ``tri_tilexbar``, c959c27, 187,978 gates (8,722 flip-flops)
     - ``gen_tile[0].u_tile.u_tilexbar`` / ``hammer smoke amo_add``
     - 16.1 / 20.7 min, 7.12 / 3.24 GB
     - PASS all three. ``hammer`` 9,498 cycles, 81 words, worst 32 cycles (bound 40). ``smoke`` 889
       commits match Spike. ``amo_add`` 16 harts x 64 atomic increments, worst AMO 34 cycles (bound
       40)
     - the checkers of the replaced crossbar
   * - synthesized ``tri_vlsu``, c959c27, 121,995 gates (5,480 flip-flops)
     - ``gen_tile[0].u_tile.gen_core[0].g_vec.u_vlsu`` / ``vmem_smoke vec_mem``
     - 10.5 / 15.0 min, 6.05 / 2.68 GB
     - PASS both. ``vmem_smoke`` 1,568 cycles, 297 commits of hart 0 match Spike, 13 of them vector
       instructions. ``vec_mem`` 45,689 cycles, 5,279 commits of each of the 16 harts match Spike,
       808 of them vector instructions
     - the checkers of the replaced unit
   * - routed ``tri_vlsu`` of 4ed3004 (Earlier layouts), run on the RTL and testbench of aba3ffe,
       121,995 gates (5,480 flip-flops)
     - ``gen_tile[0].u_tile.gen_core[0].g_vec.u_vlsu`` / ``vmem_smoke vec_mem``
     - 11.1 / 15.5 min, 6.77 / 2.74 GB, 279.8 MB of C++
     - PASS both. ``vmem_smoke`` 3,967 cycles, 931 commits of hart 0 match Spike, 49 of them
       vector instructions, and its 167 state words. ``vec_mem`` 51,697 cycles, 5,913 commits
       of each of the 16 harts match Spike, 844 of them vector instructions, and the 167 state
       words of each hart
     - the checkers of the replaced unit
   * - synthesized ``tri_vec``, 9a21194, testbench of 3ac8462
     - ``gen_tile[0].u_tile.gen_core[0].g_vec.u_vec`` / ``vmem_smoke vec_mem``
     - 29.1 / 39.2 min, 8.82 / 5.51 GB
     - PASS both. ``vmem_smoke`` 3,967 cycles, 931 commits of hart 0 match Spike. ``vec_mem``
       51,697 cycles, 5,913 commits of each of the 16 harts match Spike, 844 of them vector
       instructions. Hart 0 matches Spike on its 167 state words (the vector CSRs and
       v0 to v31 included) in both, and harts 1 to 15 on their vector register writes and
       state in ``vec_mem``
     - the vector register writes of hart 0 (49 and 844 instructions), and the checkers of
       ``tri_vec`` and of its divider, multiplier, fixed-point and permutation units for hart 0
   * - synthesized ``tri_core`` with debug, 0573c90, 62,007 cells (5,535 flip-flops), testbench
       of 2c00ea5 and comparison script of 7f14588
     - ``gen_tile[0].u_tile.gen_core[0].u_core`` / ``dbg_gate`` (``make gate-debug``)
     - 29.4 / 34.1 min, 8.14 / 3.57 GB
     - PASS. 67,736 cycles, 62 s of simulation. 18 stops (6 halts between minstret 302 and
       1,876, each followed by 2 steps) match Spike on dpc, dcsr and 45 registers each, 810
       values in all. The writes of s3, mtvec, mscratch and dscratch0 read back. Hart 0 matches
       Spike on its 167 state words. Every stop came in the same cycle and at the same minstret
       as in the RTL run
     - the 2,699 commits of hart 0, and the commit monitor, core checkers and ``tri_core_mon`` of
       hart 0
   * - synthesized ``tri_core`` with debug, a68734f (``make synth``), the same netlist byte for
       byte, testbench and comparison of a68734f
     - ``gen_tile[0].u_tile.gen_core[0].u_core`` / ``dbg_gate`` (``make gate-debug``)
     - 27.9 / 33.1 min, 8.15 / 3.57 GB
     - PASS, 81 s of simulation, the same 18 stops, 810 values and halt log as above
     - as above
   * - synthesized ``tri_core`` with debug and the debug marker, 6ce253f (``make synth``),
       61,564 cells, testbench and comparison of 6ce253f
     - ``gen_tile[0].u_tile.gen_core[0].u_core`` / ``dbg_gate`` (``make gate-debug``)
     - 26.2 / 32.6 min, 8.63 / 3.65 GB
     - PASS, 83 s of simulation, 18 stops (6 halts, 12 steps) and 810 register values equal
       to Spike, and the planted change in the first stop reported
     - as above
   * - routed ``tri_core`` with credit-free vector loads and stores of ac7e9fc (Routed
       blocks), 60,731 cells, testbench and comparison of 3f80d15
     - ``gen_tile[0].u_tile.gen_core[0].u_core`` / ``dbg_gate`` (``make gate-debug``)
     - 30.8 / 41.0 min, 9.56 / 3.64 GB, beside a unit suite
     - PASS. 18 stops (6 halts, 12 steps) and 810 register values equal to Spike, the planted
       change in the first stop reported, and hart 0's 167 state words equal to Spike
     - as above
   * - routed ``tri_core`` with the check report of ad264ce (Earlier layouts), 61,655 cells,
       testbench and comparison of 43e8f3b
     - ``gen_tile[0].u_tile.gen_core[0].u_core`` / ``dbg_gate`` (``make gate-debug``)
     - 43.9 min / 161 s, 7.92 GB, beside a layout on six threads, a second gate-level build and
       a CI run
     - PASS. 18 stops (6 halts, 12 steps) and 810 register values equal to Spike, the planted
       change in the first stop reported, and hart 0's 167 state words equal to Spike
     - as above
   * - routed ``tri_core`` with debug of 4b5f2cc (Earlier layouts), 61,253 cells, testbench and
       comparison of 17703c3
     - ``gen_tile[0].u_tile.gen_core[0].u_core`` / ``dbg_gate`` (``make gate-debug``)
     - 53.2 / 60.8 min, 8.10 / 4.06 GB, beside a layout on six threads
     - PASS. 67,736 cycles, 233 s of simulation, 18 stops (6 halts, 12 steps) and 810 register
       values equal to Spike, the planted change in the first stop reported, and hart 0's 167
       state words equal to Spike
     - as above
   * - synthesized ``tri_vlsu`` with the issue after the hand-over, from the layout run of
       e12a1ad, 65,841 cells, testbench of 237d2fe
     - ``gen_tile[0].u_tile.gen_core[0].g_vec.u_vlsu`` / ``vmem_smoke vec_mem``
     - 36.3 / 42.2 min, 7.86 / 4.14 GB, beside a layout on five threads and a CI run
     - PASS both. ``vmem_smoke`` 3,972 cycles, 931 commits of hart 0 match Spike, 49 of them
       vector instructions, and its 167 state words. ``vec_mem`` 49,592 cycles, 5,913 commits
       of each of the 16 harts match Spike, 844 of them vector instructions
     - the checkers of the replaced unit
   * - synthesized ``tri_vlsu`` with the checks ahead of older accesses, from the layout run of
       43e8f3b, 66,855 cells, testbench of 43e8f3b
     - ``gen_tile[0].u_tile.gen_core[0].g_vec.u_vlsu`` / ``vmem_smoke vec_mem``
     - 53.6 min / 8 and 97 s, 8.29 GB, beside a layout on six threads, a second gate-level
       build and a CI run
     - PASS both. ``vmem_smoke`` 3,972 cycles, 931 commits of hart 0 match Spike, 49 of them
       vector instructions, and its 167 state words. ``vec_mem`` 50,128 cycles, 5,913 commits
       of each of the 16 harts match Spike, 844 of them vector instructions
     - the checkers of the replaced unit
   * - synthesized ``tri_vlsu`` with the check walker, from the layout run of d61c167 (RTL of
       6b104af), 56,220 cells, testbench of 17703c3
     - ``gen_tile[0].u_tile.gen_core[0].g_vec.u_vlsu`` / ``vmem_smoke vec_mem``
     - 57.0 / 65.0 min, 7.74 / 3.95 GB, beside a layout on six threads
     - PASS both. ``vmem_smoke`` 3,972 cycles, 931 commits of hart 0 match Spike, 49 of them
       vector instructions, and its 167 state words. ``vec_mem`` 51,503 cycles, 5,913 commits
       of each of the 16 harts match Spike, 844 of them vector instructions
     - the checkers of the replaced unit

The first two ``dbg_gate`` rows predate the debug marker in the requests of ``tri_core``
(0ea82ce). The third netlist carries it.

The bank netlists come from the revision just before the bank's unused ``BANK_ID`` parameter was
removed. That removal is the only change in ``rtl/mem``, ``rtl/lib`` and ``rtl/include`` since,
so their ports and logic are those of the release ``tri_bank``. Both flatten to the same 13,653
gates (6,671 AND, 3,554 OR, 2,818 NOT and 608 flip-flops). The routed netlist has 111 cells more
than the synthesized one, clock tree and hold buffers and resized cells, and the buffers vanish
in flattening. The smoke program on hart 0 writes and reads 64 consecutive words, which span all
32 banks twice, and stores bytes and halfwords into bank 0, so the single replaced bank also
serves reads, full writes and read-modify-writes. The simulation itself took 4 to 11 s. The
netlists of that layout were not run again on later testbenches. The routed netlist of the
second layout, on d8cf465, replaced all 32 banks in ``smoke`` on the release testbench.

The DMA's macro wrapper and the network are the parts whose synthesis mismatches a tile netlist
would leave unseen (``design_review.rst``, row 43). The DMA and network netlists come from the
first cluster run, and the case ran the RTL of its time around them. ``tri_net`` had since gained
its ``TILES`` parameter, whose default is the size of that run. Neither netlist has been
synthesized and run again since the RTL changes named in the table. The routed DMA channel of the
release RTL, with its register-file wrapper, replaced channel 0 in six DMA cases instead, and the
routed ``tri_vlsu`` of the release RTL the load-store unit of hart 0, each on aba3ffe, whose RTL
and tests are those of e0db52d apart from how ``dv/tb/tri_spike.py`` lists state mismatches. The
``tri_sysnode_host`` RTL is unchanged since 4893032, and its netlist replaced the RTL beside the
cluster synthesis and a CI run. The ``tri_core``, ``tri_icache``, ``tri_tilexbar`` and
``tri_vlsu`` runs used the RTL and testbench of c959c27 and ``dv/gate/gate.mk`` of commit cb6e719,
which runs every case of ``GATE_CASE`` on one build, except the ``tri_core`` and ``tri_vec`` rows.
Those are their runs with the netlists of 9a21194 on the testbench of 3ac8462, which brought the
final state comparison and the start-up code that makes every case longer than before. The core's
earlier runs on c959c27 (``GATE_SPIKE=0``, then the testbench of d6a954d) and the vector unit's on
7915068 passed the same cases without the state comparison. The RTL of both units is the same on
every one of these commits.

Monitors of a replaced unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A netlist given by a path carries none of the unit's bound checkers and monitors, while the other
instances keep theirs. For ``tri_core`` this takes out the commit monitor, the core checkers and
the testbench's data-port monitor (``tri_core_mon``) of hart 0. The monitor reads the trace
signals inside the core, which the netlist does not have, so the commits of hart 0 are not
compared and hart 0 is checked through its final state instead, ``smoke`` reports no core
requests, and the latency bound of ``hammer`` covers harts 1
to 15 only. In the other unit runs the monitor sits at the RTL cores, so the bound is checked
for all 16 harts, including their accesses through the crossbar netlist.

The vector write log comes from ``tri_vec_commit_mon``, bound to ``tri_vec``. It takes each
dispatch from the unit's request port and reads the trace signals (``trace_wr_valid``,
``trace_wr_reg``, ``trace_wr_value``, ``trace_wr_seq``, ``trace_done_valid``,
``trace_done_seq``) to log one record per vector instruction with the final value of every
vector register it wrote. The netlist has none of them, so for hart 0 the comparison leaves out
these records, the vector register values, the check that every dispatched instruction finished
and the monitor's own trace errors. The commit log of hart 0 comes from ``tri_commit_mon`` on
``tri_core``, outside the vector unit, and is compared in full, including the scalar results
that the netlist returns to the core (3 in ``vmem_smoke``, and 34 in ``vec_mem`` from 33
``vmv.x.s`` and one ``vcpop.m``). ``vec_mem`` ends with a ``vmv.x.s`` of every vector register
and reads its data area back with scalar loads, so element 0 of each final register and the
final contents of the area reach the compared commits of hart 0. The final state comparison
adds every element of v0 to v31, vtype, vl, vstart and vxsat of hart 0, as its program stores
them at the end. The counts of scalar results above are those of the 7915068 run, before the
start-up code stored the vector registers.

Debug case on a core netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With its commit monitor gone, a ``tri_core`` netlist is checked by ``make gate-top`` through
its final state alone. ``make gate-debug GATE_NETLIST=<netlist>`` also checks hart 0 while the
program runs, through its debug ports, which the netlist has. It runs the case ``dbg_gate``
with the netlist in place of ``gen_tile[0].u_tile.gen_core[0].u_core`` and then compares the
debugger's reads with Spike in ``dv/gate/debug_halts.py``. ``make test-top-dbg-gate`` runs the
same case and comparison on the RTL testbench. Neither target is in CI.

The program, ``dv/gate/dbg_gate.S``, runs on hart 0 alone for about 2,700 instructions. Each of
its 36 passes loads, multiplies, divides and stores words of all 32 banks, runs an AMO, and
runs a vector load, add, saturating add, reduction and store with vl from 1 to 4. Every third
pass takes an ecall, a misaligned load or an access to a missing CSR, and mtvec switches to
vectored mode halfway. The program reads no counter, so every register it writes is comparable.

The debugger halts hart 0 six times, each when the hart's retired count in tri_ctrl passes a
seeded target between 150 and 2,300, and steps it twice at every halt. At each of the 18 stops
it reads with Access Register commands:

- minstret, mcycle, dpc and dcsr,
- mstatus, mie, mtvec, mscratch, mepc, mcause and mtval,
- vstart, vxsat, vxrm, vcsr, vl, vtype and vlenb,
- x1 to x31, and then minstret, mcycle and mhartid again.

Neither counter may move while the hart is halted, and mcycle must exceed minstret. At the
second halt the debugger writes s3, mtvec, mscratch and dscratch0, reads each back and then
restores the first three, so the run stays comparable with Spike. The script runs Spike to the
stop's minstret, adding the five instructions of Spike's boot code, and takes Spike's state
there or one or two steps later, because a hart halted at a trap handler's first instruction
has the count of the trapping instruction. The stop's dpc must equal Spike's pc, and every
other register its value, except a GPR that the start-up code has not yet cleared. dcsr must read debugver 4, stopcount 1, prv 3 and cause 3 after a
halt or cause 4 with the step bit after a step. A vector CSR must read with cmderr 3 exactly
when Spike's mstatus.VS is Off. As a check of the check, x5 and mcause of the first stop are
changed in turn and must each be reported. The final state of hart 0 is compared by
``make gate-top`` as in the other cases.

Size limits
~~~~~~~~~~~

Verilator inlines the bank netlists into one flat model, as it would a tile netlist, so we scale
the difference between the two bank runs, 31 bank netlists of 5,108 cells (158,348 cells) in
place of their RTL, linearly to a tile. A tile has about 1.44 million cells (four cores of 57k,
four vector units of 205k, four load-store units of 54k, a cache of 50k, a crossbar of 89k and
eight banks of 5k), 9.1 times as many.

.. list-table:: Tile estimate from the two ``make gate-top`` bank runs (all banks against one bank)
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

The tile figures include the rest of the cluster in RTL. The lower peak adds the 5.2 GB of the
three compilers in the all-banks run to Verilator's 15.8 GB, and the upper one scales the whole
peak. The estimate is more likely low than high, because the difference also takes out 31 RTL
banks and Verilator's memory on one flat module of about 3.8 million gates may grow faster than
linearly. The network run gives a second point. Verilator took 5.85 GB more than in the
one-bank run for the 220,829 cells of the network, which scales to about 42 GB for Verilator
alone at the 1.57 million cells of a tile of the first cluster netlist.

The whole cluster netlist has 6,347,118 cells and would need far more than 45 GB for Verilator
alone. The fallback is one tile as a netlist with the rest in RTL
(``GATE_REPLACES=gen_tile[0].u_tile``, the tile module of the cluster netlist, ``GATE_SPIKE=0``
for the smoke case). The tile module
has 1,482,451 cells, a little more than the estimate, and does not fit the 23 GB machine at three
build jobs. With ``GATE_JOBS=1`` it would need about 17.5 GB, which leaves too little on a
machine that also runs layouts, and the network point suggests it may not fit at any job count.
The fallback has not been run.

We also tried a flattening that keeps the netlist's modules apart, so that Verilator could build
a module once for all its instances. On a two-level netlist made from the bank netlist,
Verilator still generated evaluation code per instance (135.5 MB of C++ for 64 bank instances),
and its hierarchical build compiled the blocks' contents again at the top. The build was
stopped before the C++ compile because the machine was paging, and that version is not in the
tree.

Misses and waivers
------------------

- ``tri_tilexbar`` is 98,509 cells against its 60,000-cell budget after four attempts, the
  fewest being 84,883 in attempt 1 (Tile crossbar). In tile run 3 its ingress-to-bank path had
  1,069 ps of logic against about 1,000 ps, with 634.5 ps of slack left (Tile).
- ``tri_net`` at two tiles missed its layout twice, at pin placement and then at the hold repair
  with -228.5 ps left after 9,408 buffers, so it is laid out by its units (Blocks not laid out).
- ``tri_vlsu`` and ``tri_icache`` were stopped for time in the detailed router at 40 % use, and
  both met at 30 %.
- ``tri_dma`` is 68,742 cells, above the 40,000 of a block laid out whole, so it is laid out by
  its channel, which met. The level above the channels has not been laid out. ``tri_vec`` is
  212,640 cells, above the 205,357 before its eight in-flight tags.
- The first layouts of ``tri_sync`` (-5.5 ps) and ``tri_axi`` (-4.2 and -2.3 ps) missed hold at
  BC. The current layouts meet with the 50 ps margin (Hold at registered outputs).
- The first layouts of the request link, register link and system node port stopped at the
  hold repair's buffer limit with the earlier constraints (+8.0, +3.0 and -13.0 ps). They now
  repair hold to 20 ps instead of the 50 ps of every other block, and end with 17.3 ps or more
  at BC.
- Every synthesis figure but those of ``tri_core`` and ``tri_vec`` on 9a21194 was measured with
  the earlier constraints and not rerun.
- ``tri_ctrl`` is laid out at ``PERF_HARTS`` 8, ``tri_vec_regfile`` at ``WIDTH`` 64 and
  ``tri_tilexbar`` at ``TILES`` 2, not at the size the cluster builds. The two-tile crossbar has
  63,129 cells after synthesis, a little above the 60,000 of a unit. The first
  ``tri_vec_regfile`` layout was stopped for time.
- The full cluster is timed one corner at a time, without the register-to-register report and
  without its reset tree, because its netlist needs more memory to time whole than the 23 GB
  machine has. The tile with its vector units is timed only as a module of the cluster netlist.
- Hold at BC before the clock tree is -0.9 ps in the cache, the tile and the cluster netlists.
  It is left to the flow's hold repair after the clock tree.
- Gate-level runs compare no commits of a hart whose ``tri_core`` is the netlist and no vector
  register writes of a hart whose ``tri_vec`` is, and the replaced instance has none of its
  checkers. The ``tri_sysnode_host`` cases are not compared with Spike. The DMA and network
  netlists of the first cluster run are of an earlier source and were not run again, and the
  routed DMA channel replaced only channel 0, with the level above it in RTL. A gate-level run
  cannot use ``+kernel_trace``.
- Icarus warns about three ``ifnone`` timing paths of the flip-flop models in ``make xstart``,
  which has no delays.

Not run
-------

- ``make synth BLOCK=tri_tile`` with its vector units on its own, and any tile synthesis since
  its units became kept levels and its tags were split. The tile has been timed as a module of
  the cluster netlist (Full cluster).
- Any ``make pnr`` of the level of ``tri_dma`` above its channels and of the top level of
  ``tri_vec``, because only one layout or cluster synthesis runs at a time on the build machine.
  The tile and the cluster are not laid out.
- ``make synth`` of any block but ``tri_core`` and ``tri_vec`` again with the current
  constraints.
- The crossbar and the network at three tiles.
- The minimal build (vector units, SECDED and PMP removed) in any flow step.
- ``make gate-top`` on the assembled netlist or on a tile netlist. It has run with the bank
  netlists, the DMA and network netlists of the first cluster run, the routed
  ``tri_sysnode_host``, the routed ``tri_vlsu`` of hart 0 and DMA channel 0, the synthesized
  core, cache, crossbar and load-store unit of tile 0, and the synthesized ``tri_vec`` of hart
  0, the core and ``tri_vec`` of hart 0 compared through the final state their programs store.
  The routed ``tri_core`` and ``tri_icache`` netlists have not replaced their RTL in a top-level
  case, and no kernel run has used a netlist. The network netlist was not synthesized and run
  again after its RTL changed, and the earlier bank netlists not on a later testbench.
- ``make xstart`` of any routed netlist not in the X-start table, and of the cluster netlist.
- KLayout DRC or LVS of the GDS. The only DRC figure is the detailed router's.
- A check that the top-level clock tree brings the clock to neighbouring blocks within the skew
  that the port delays allow (40 ps less a flip-flop's hold time), which needs a chip-level
  clock tree.
