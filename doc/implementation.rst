Implementation
==============

The design is synthesized for the ASAP7 PDK with Yosys and timed with OpenSTA at 333 MHz (3000 ps)
at the slow corner (SS, 0.63 V, 100 C). ``make synth`` runs the flow and writes its report to
``synth/report.txt`` in the build folder. It runs outside CI and needs ``FLOW_HOME`` to point at
an OpenROAD flow installation, from which the ASAP7 Liberty files are read.

Synthesis
---------

The default build is too large to synthesize in one piece on a shared machine. Its 16 routers
alone exceed two million cells, because every router buffers four flits of 361 bits for each of
three virtual channels on each port. ``make synth`` therefore synthesizes every distinct unit of the
default build once, at the parameters it has in the default build, and times it alone with its
ports constrained as the top level drives and loads them. Instances that differ only in their
identity inputs (core, bankset, bank, router and endpoint numbers) share one netlist. Both memory
interfaces have the same logic, so only port 0 is synthesized.

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Unit
     - Top module and parameters
     - Instances in the default build
   * - ``core_port``
     - ``cm_core_port``
     - 8
   * - ``edge_node``
     - ``cm_edge_node``
     - 8
   * - ``router_edge``
     - ``cm_router``, one local port
     - 8 (the edge routers) and the maintenance and spare corners
   * - ``router_center``
     - ``cm_router``, two local ports with bypass
     - 4
   * - ``router_corner``
     - ``cm_router``, two local ports
     - 2 (the memory corners)
   * - ``mesh_endpoint``
     - ``cm_mesh_endpoint``
     - 5 (four memory links and the maintenance link)
   * - ``hub_switch``
     - ``cm_hub_switch``
     - 1
   * - ``bank_yard``
     - ``cm_bank``, HUB = 0
     - 32
   * - ``bank_hub``
     - ``cm_bank``, HUB = 1
     - 4
   * - ``locator``
     - ``cm_locator``
     - 4
   * - ``mem_if``
     - ``cm_mem_if``, PORT = 0
     - 2
   * - ``maint``
     - ``cm_maint``
     - 1

Every unit is read with ``read_slang`` with ``SYNTHESIS`` and ``CM_MACRO_BLACKBOX`` defined, so
that the SRAM macros chosen by the RAM wrappers stay black boxes with the pins of their Liberty
views. The standard cells are the RVT cells of the slow corner. Yosys flattens the unit, maps
the flops and then maps the logic with ABC at a 3000 ps delay target, with the cells that the
ASAP7 platform marks as not to be used excluded. OpenSTA links the netlist against the same
cells and the macro Liberty files.

Timing constraints
------------------

The constraints are in ``syn/cm_l2.sdc``. The clock is ideal and there are no wire parasitics, so
the results do not include clock skew or wire delay beyond the pin loads. Recovery and removal
checks of the asynchronous reset are disabled because the reset tree is built at placement, so
only data pins are timed. A unit's identity inputs are tied to constants at the top and no path
starts at them.

Each port gets an input or output delay, the share of the cycle that the top level spends outside
the unit on that port. A port launched or captured by a register on the other side leaves a fifth
of the cycle for the wire and the flop. A message on an endpoint channel passes the sending unit,
the fabric (edge node, hub switch or mesh endpoint) and the receiving unit in one cycle, so each
gets a third of it. A sideband between two units is split in half.

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Ports
     - Outside the unit
     - Reason
   * - mesh links between routers, credits, the core channels of the adapter, AXI, APB,
       ``init_done_i``, ``rst_ni``
     - 600 ps
     - registered on the other side
   * - endpoint channel ports of a client unit (``ep_*`` of the adapter, the banks, the locator,
       the memory interface and the maintenance unit)
     - 2010 ps
     - the fabric and the other client take two thirds
   * - client-side ports of the fabric, and the fabric's injection into its router
     - 990 ps
     - each client takes a third
   * - local input ports of a router
     - 2010 ps
     - they arrive from a client through the fabric
   * - sidebands (error reports, injection controls, event counts, fill and write-back credits)
     - 1500 ps
     - logic on both sides

Results
-------

The table lists the units measured so far with ``make synth``. Cells count standard cells, area
includes the macros, and slack is the worst setup slack at the slow corner. ``core_port`` and
``router_edge`` were measured with the ABC speed script of the OpenROAD flow, before the flow
moved to the default ABC script of Yosys to shorten run time. The other units were not measured,
because synthesis on the shared machine did not finish in time.

.. list-table::
   :header-rows: 1
   :widths: 20 14 10 16 16 24

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Worst slack (ps)
     - Worst path
   * - ``core_port``
     - 55,164
     - 5
     - 8,602
     - +114
     - ``ep_rx_flit_i`` to a reorder buffer register
   * - ``router_edge``
     - 152,570
     - 0
     - 20,404
     - +608
     - local ``in_valid_i`` to an input buffer register
   * - ``mesh_endpoint``
     - 21,893
     - 0
     - 3,187
     - +438
     - ``tx_valid_i`` to ``router_flit_o``
   * - ``edge_node``
     - 51,124
     - 0
     - 5,972
     - -202 (fails)
     - ``core_tx_flit_i`` to ``router_flit_o``

Not measured: ``hub_switch``, ``hub_subbank``, ``bank_yard``, ``locator``, ``migration``,
``mem_if``, ``maint``, ``router_center`` and ``router_corner``.
