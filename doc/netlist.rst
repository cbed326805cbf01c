Netlist Checks
==============

The synthesized netlist of the pnr build (CfgPnr, 128 KiB, 8 ways) is checked in two
simulations by ``make netlist-check``. The netlist is the flow's synthesis result
``1_2_yosys.v`` under ``build/syn/orfs/results/asap7/svl2_top/pnr``, the same file that
``make synth SYN_BUILD=pnr`` times, and it is never committed. The target first calls the flow's
own rule for that file, which synthesizes again only when a source is newer than the netlist.
It then runs the smoke test on the netlist in Verilator and an X start of the netlist in Icarus.
Both run even when the first fails, and the target fails when either does. A missing netlist,
cell report, simulator or cell model, a build error, a crash or a log without its pass line is a
failure.

Simulation models
-----------------

The standard cells are simulated with the platform's models, ``*_RVT_*.v`` and ``empty.v`` of
``$FLOW_HOME/platforms/asap7/verilog/stdcell``, read where they lie. ``dff.v`` of the same folder
is not read, because it repeats three flops of the sequential models without their UDP tables.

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
and ``-DSVL2_TB_NETLIST`` on the netlist, the macro models and the cell models, and runs the
smoke test with seed 1 (``NETLIST_TEST`` and ``NETLIST_SEED`` select another test and seed).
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
