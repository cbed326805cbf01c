Netlist Checks
==============

The synthesized netlist of the pnr build (CfgPnr, 128 KiB, 8 ways) is checked in two
simulations by ``make netlist-check``. The netlist is the flow's synthesis result
``1_2_yosys.v`` under ``build/syn/orfs/results/asap7/svl2_top/pnr``, the same file that
``make synth SYN_BUILD=pnr`` times, and it is never committed. The target first calls the flow's
own rule for that file, which synthesizes again only when a source is newer than the netlist.
It then runs an X start of the netlist in Icarus, and the smoke test in Verilator on the same
netlist converted to generic gates. Both run even when the first fails, and the target fails
when either does. A missing netlist, cell report, Liberty file, simulator or cell model, a failed
conversion, a build error, a crash or a log without its pass line is a failure, and so is a
conversion or build that runs past ``NETLIST_BUILD_SECONDS`` (7,200 s) or a run past
``NETLIST_RUN_SECONDS`` (3,600 s).

Simulation models
-----------------

In the X start the standard cells are simulated with the platform's models, ``*_RVT_*.v`` and
``empty.v`` of ``$FLOW_HOME/platforms/asap7/verilog/stdcell``, read where they lie. ``dff.v`` of
the same folder is not read, because it repeats three flops of the sequential models without
their UDP tables.

The top-level test does not read the cell models, because Verilator 5.052 had not finished
elaborating the netlist with them after 80 minutes. ``dv/netlist/svl2_netlist_gates.tcl`` has
Yosys read the Liberty files of the slow corner that synthesis used, the standard cell libraries
without ``-lib``, so that each cell becomes the logic function and the flop that its Liberty
entry states. The netlist is then flattened and written again as one module of simple
assignments and flops, ``build/netlist/svl2_top_gates.v``, with the macros kept as instances of
the models below. That file is a build product and is never committed. The script fails on a
cell that has no function in the Liberty files, on an undriven or multiply driven net, and on any
cell other than a gate, a flop or a macro left after the conversion.

The gate functions come from the Liberty files, not from the cells' Verilog models. The
top-level test therefore checks synthesis and technology mapping of the logic, but not the
cells' own simulation models, which only the X start uses.

The macros are simulated with the models of ``rtl/asap7``. Their port names, directions and bus
widths were compared with the Liberty (``lib/NLDM``) and LEF views of each platform macro and
agree for all eight kinds, of which the pnr build places ``fakeram7_256x256`` and
``fakeregfile_128x64``. The platform's own Verilog models are not used. Its register file models
have the pins of a single-port RAM, and its fakeram7 models write the OR of the new and the old
word.

.. list-table:: Macro models
   :header-rows: 1
   :widths: 24 30 46

   * - Kind
     - Ports
     - Behaviour at the rising clock edge
   * - ``fakeram7`` 256x256, 2048x39, 256x34, 256x32, 128x64
     - ``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in``, ``rd_out``
     - With ``ce_in`` high, the row at ``addr_in`` is written with ``wd_in`` when ``we_in`` is
       high, and its old contents are registered on ``rd_out``. After an edge with ``ce_in``
       low, ``rd_out`` is unknown.
   * - ``fakeregfile`` 128x64, 64x64, 32x46
     - ``rclk``, ``ren_in``, ``raddr_in``, ``rdata_out``, ``wclk``, ``wen_in``, ``waddr_in``,
       ``wdata_in``, ``wmask_in``
     - With ``wen_in`` high, the bits of ``wdata_in`` selected by ``wmask_in`` are written at
       ``wclk``. With ``ren_in`` high, the row at ``raddr_in`` is registered on ``rdata_out`` at
       ``rclk``, and a read of a row written at the same edge returns the old row. After an edge
       with ``ren_in`` low, ``rdata_out`` is unknown.

An enable that is unknown at an edge writes X into the addressed row, and an address that is
unknown while a write may take place writes X into every row. The same models are checked
against the behavioural arrays by ``make unit-sram``.

Top-level test on the netlist
-----------------------------

Verilator builds the top-level testbench ``dv/tb/svl2_tb_top.sv`` with ``-DSVL2_CFG=CfgPnr``
and ``-DSVL2_TB_NETLIST`` on the gate netlist and the macro models, and runs the smoke test with
seed 1 (``NETLIST_TEST`` and ``NETLIST_SEED`` select another test and seed). The testbench's
package does not compile in Icarus, so this test runs in Verilator only.
The smoke test compares the data of every load with the reference model, moves lines between
the L1 models through sharing, ownership changes and WriteBack, runs 3,000 cycles of random
traffic, and then reads the footprint back and compares the counters. Verilator has no X, so
the flops of the netlist start from random values (``+verilator+rand+reset+2``) and the reset
alone must bring the block to a known state.

The netlist is flattened and keeps none of the RTL hierarchy, so ``SVL2_TB_NETLIST`` leaves out
the parts of the testbench that read the design by hierarchy.

.. list-table:: Checks left out of the netlist build
   :header-rows: 1
   :widths: 35 65

   * - Part
     - Effect
   * - ``svl2_tb_bank_checker``, bound to ``svl2_bank``
     - ``dv/tb/svl2_tb_checkers.sv`` is not compiled. Single writer, inclusion, one
       transaction per line, the MSHR ceiling, one answer per request and the read wait bound
       are not checked inside the banks. The reference model and the L1 models still check
       every response at the ports.
   * - Assertions of the RTL
     - They are not synthesized, so no handshake, FIFO or invariant assertion runs.
   * - Counters of ``dv/tb/svl2_tb_stages.svh``
     - The stage, credit cause, head cause and S1 use counters stay at zero. They are
       diagnostic printouts of the latency and fairness tests, and no check depends on them.
   * - Cover tests of ``dv/tb/svl2_tb_cover_tests.svh``
     - They force flops by hierarchy. On the netlist each of them fails as an unknown test.
   * - Cover points of ``dv/tb/svl2_tb_cover.sv``
     - They are compiled into coverage builds only.

X start in Icarus
-----------------

``dv/netlist/svl2_tb_xstart.sv`` simulates the netlist in Icarus from the unknown state that
Icarus gives every flop, macro row and undriven register. Every input of the block is held idle
and known throughout. The clock runs for 4 cycles with ``rst_ni`` unknown, ``rst_ni`` is then
held low for 8 cycles and released at a falling edge, and the outputs are watched for 600 cycles
after the release, which covers the walk of 128 sets and the return of the initial credits. The
outputs are sampled at every falling edge. The port widths of the bench are read from the
declarations in the netlist.

.. list-table:: Checks of the X start
   :header-rows: 1
   :widths: 30 70

   * - Phase
     - Check
   * - Before reset
     - At least one control output is unknown, which shows that the simulation starts from X.
   * - Reset asserted
     - Every control output is known, and every one but PSLVERR is low.
   * - 600 cycles after reset
     - Every control output is known at every sample.
   * - After the walk
     - STATUS.INIT_DONE reads 1 over APB within the 600 cycles, and ID reads 0x5356_4C32,
       both with PREADY and PSLVERR known.
   * - End
     - Every core has received at least one pulse on each of its four credit outputs.

The control outputs are ``core_req_rd_credit_o``, ``core_req_wr_credit_o``,
``core_rsp_valid_o``, ``core_snp_valid_o``, ``core_snprsp_credit_o`` and ``core_ack_credit_o``
of every core, AWVALID, WVALID, BREADY, ARVALID and RREADY of the memory master, AWREADY, WREADY,
BVALID, ARREADY and RVALID of the io slave, ``apb_pready_o``, ``apb_pslverr_o`` and ``irq_o``.
The check fails on the first unknown or high-impedance bit of any of them.

Results
-------

The netlist was synthesized with ``make synth SYN_BUILD=pnr JOBS=2`` from an earlier tree, and the
two steps of ``make netlist-check`` were run as ``make netlist-xstart`` and
``make netlist-test``, on a machine shared with other builds and tests (load average 21 to 35
on eight cores).
Since that tree the bank arbiter's pick, the MSHR unit's pass pick, the port's snoop response and
acknowledge unit and the quota's release have changed, each proved cycle-exact with the logic it
replaced (Saverne-L2 Verification and Implementation, section Synthesis and layout), and the two
steps have not been run again on a netlist of this tree.

.. list-table:: Netlist check results
   :header-rows: 1
   :widths: 28 44 28

   * - Step
     - Result
     - Time
   * - Synthesis of the pnr build
     - 239,127 cells, of which 34 are macros (24 ``fakeram7_256x256``, 10
       ``fakeregfile_128x64``), 6,105 flops with asynchronous reset and 36,114 without
     - 3,212 s
   * - Conversion to gates
     - 494,140 cells: 228,006 AND, 124,043 OR, 93,733 NOT and 6,105 AND-NOT gates, the
       42,219 flops and the 34 macros
     - 684 s (122 s of CPU)
   * - X start in Icarus
     - Pass. 31 of the 38 control output bits are unknown before reset, and none is unknown
       or high in reset or in the 600 cycles after it (11,533 checks). STATUS.INIT_DONE reads
       1 132 cycles after the release, ID reads 0x5356_4C32, and each core receives 2 REQ
       read, 1 REQ write, 1 SNPRSP and 2 ACK credits, the counts of CfgPnr.
     - Build 79 s, run 239 s
   * - Smoke test on the netlist in Verilator
     - Pass in 4,369 cycles with no error. Every load matched the reference model (346
       loads, 207 stores, 460 grants, 388 retries, 291 memory reads, 149 memory writes), and
       the footprint read back and the counters agreed.
     - Build 2,434 s (Verilator 955 s, C++ 1,513 s with the testbench's objects in the
       compiler cache), run 2 s

Before the conversion, Verilator 5.052 was still elaborating the netlist with the platform's
cell models when it was stopped after 80 minutes (53 minutes of CPU), so that build never
reached C++. With the output of the ``u_mem.live_q`` flop forced to X for 30 ns after reset, the
X start failed as it should on an earlier netlist, on BREADY, RREADY and PREADY. The same smoke
test on the RTL at CfgPnr, built with Verilator from the same tree, also passes in 4,369 cycles,
with every count that the testbench prints equal to the netlist run. No fault has been planted
in the gate netlist to show the smoke test failing on it.
