Butterfly NoC microarchitecture
===============================

This document describes how the NoC is built and where its units meet. The
behaviour at the ports is specified in the NoC interface specification,
which decides wherever the two differ.

Block diagram
-------------

::

   req_*[0..3] (AXI4 slaves)
        │
   ┌────┴──────── row 0 ─────────────────────────────────────────┐
   │ g_node[0..3]:  bfy_noc_ni_req ◄──► bfy_noc_router            │
   └────────────────────────────────┬────────────────────────────┘
                                    │ N/S links
   ┌──────────────── row 1 ─────────┴────────────────────────────┐
   │ g_node[4..7]:  bfy_noc_ni_mem ◄──► bfy_noc_router            │──► mem_*[8 ch + q]
   └────────────────────────────────┬────────────────────────────┘    (AXI4 masters)
                                    │ N/S links
   ┌──────────────── row 2 ─────────┴────────────────────────────┐
   │ g_node[8..11]: bfy_noc_ni_req ◄──► bfy_noc_router            │
   └────┬────────────────────────────────────────────────────────┘
        │
   req_*[4..7]

   apb_* ──► bfy_apb_bridge ──► bfy_noc_regs ──► tables, period, channel position,
                                  ▲      │       run, bounds ──► every NI
              bfy_noc_check ◄─────┘      └──► start (2 stages) ──► every slot counter
              collisions, idle, latency and violation events ◄── routers and NIs

   NI of one node:
   AXI ──► queues, packers ──► bfy_noc_inject ──► router LOCAL input
   AXI ◄── buffers ◄────────── bfy_noc_eject ◄─── router LOCAL output
                               credits ──► bfy_noc_inject

Every node of ``bfy_noc_top`` is one ``g_node[n]`` generate block holding a
router ``u_router`` and either a requestor NI or a memory NI. The block also
carries ``inj_slot``, the NI's slot counter, which the interface
specification lists among the observation points. Neighbouring routers are
joined by two flit links, one per direction.

Clocks and resets
-----------------

Everything except the APB half of the bridge runs on ``clk``. ``rst_n`` is
released through one ``bfy_reset_sync`` of two stages at the top, and the
synchronized reset goes to every unit, so every NI leaves reset in the same
cycle and every slot counter reads 0 in the first core cycle. ``presetn``
has its own synchronizer in the ``pclk`` domain. The bridge is the
controller's ``bfy_apb_bridge``, which crosses one request and one response
by a toggle handshake through ``bfy_sync``. No other signal crosses a clock
domain.

Units and their boundaries
--------------------------

Shared types and constants live in ``bfy_noc_pkg``, including the reset
schedule, which ``scripts/noc_schedule.py`` writes between the generated
markers. Port names follow ``source_destination_meaning``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Count
     - Role
   * - ``bfy_noc_top``
     - 1
     - Mesh, reset synchronizer, start stages, APB bridge and ports
   * - ``bfy_noc_router``
     - 12
     - Five-port XY router with registered outputs and collision report
   * - ``bfy_noc_inject``
     - 12
     - Slot counter, table walk, round robin among a connection's heads,
       credit counters, owed credits, flit build, wait monitor
   * - ``bfy_noc_eject``
     - 12
     - Flit decode into a buffer write and returned credits
   * - ``bfy_noc_ni_req``
     - 8
     - AXI4 slave of one requestor: channel decode, ID rule, outstanding
       counts, W steering and packer, source queues, R and B buffers and
       return
   * - ``bfy_noc_ni_mem``
     - 4
     - Eight AXI4 masters toward one controller: AR, AW and W buffers,
       W unpacking, R packers, source queues
   * - ``bfy_noc_check``
     - 1
     - Schedule checker run at every start
   * - ``bfy_noc_regs``
     - 1
     - Register file behind the bridge, monitor registers, interrupt

Router
~~~~~~

``bfy_noc_router #(X_P, Y_P)`` takes ``link_router_flit[5]`` by input port
and drives ``router_link_flit[5]`` by output port from its output registers.
Each output selects, among the inputs whose flit ``route_port`` sends to
it, the lowest input and registers it. ``router_regs_coll`` and
``router_regs_coll_port`` are registered with the flit and report that more
than one input asked for an output. When several outputs collide in one
cycle the lowest output is reported. ``router_regs_empty`` is high when no
output register holds a flit. The crossbar is a five-way AND-OR per output
bit.

Inject unit
~~~~~~~~~~~

``bfy_noc_inject #(NODE_P, NX_P, NY_P, CONN_P, SUBS_P, RSUBS_P)`` knows its
node, and from it the node kind, the destination of every connection and
the flit kind of every sub-queue.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``regs_inj_table``, ``regs_inj_period``
     - in
     - Slot table and period of the node
   * - ``regs_inj_start``
     - in
     - Restart pulse after the start stages, the counter reads 0 in the
       next cycle
   * - ``inj_regs_slot``
     - out
     - Slot counter
   * - ``ni_inj_head_valid[conn][sub]``, ``ni_inj_head_payload[conn][sub]``
     - in
     - Source queue heads, payload already in flit layout
   * - ``inj_ni_head_pop[conn][sub]``
     - out
     - Pop of the chosen head, in the decision cycle
   * - ``ni_inj_free[conn][rsub]``
     - in
     - Destination buffer entries freed this cycle, each owes a credit
   * - ``ej_inj_credit_valid``, ``ej_inj_credit_peer``, ``ej_inj_credits``
     - in
     - Credits carried by an arriving flit
   * - ``inj_router_flit``
     - out
     - Router local input, registered
   * - ``regs_inj_mon_en``, ``regs_inj_bound[conn]``
     - in
     - Monitor enable and the bounds of the node's flows
   * - ``inj_regs_lat``, ``inj_regs_viol_inc[conn]``
     - out
     - Latency of a sent flit and violation increments, registered
   * - ``inj_regs_idle``
     - out
     - Every credit counter at its depth and nothing owed

The inject unit has one pipeline stage. In the cycle in which the counter
reads ``s - 1`` it reads table entry ``s``, forms the eligible mask of that
connection's heads (head valid and credit counter above zero), picks one in
round robin, selects its payload and the connection's owed credits, and
loads the flit into ``inj_router_flit``. In the same cycle it pops the head,
decrements the credit counter and subtracts the carried credits from the
owed count. Credits that arrive and entries that are freed in that cycle
are added at its end, so they are used from the next decision. Because a
table changes only while the NoC is stopped and idle, the entry for slot
``s`` may be read a cycle earlier to shorten the path, with the same result.

The wait monitor keeps one age counter per head. It compares the age with
the flow's bound less the connection's path delay, a constant of the
instance, and registers latency and violation events for the register file.

Eject unit
~~~~~~~~~~

``bfy_noc_eject #(NODE_P, NX_P, NY_P)`` is combinational. It decodes the
router's LOCAL output ``router_ej_flit`` into a buffer write
(``ej_ni_write_valid``, ``_peer``, ``_sub``, ``_payload``) for every flit with
payload and into returned credits (``ej_inj_credit_valid``, ``_peer``,
``ej_inj_credits``) for every flit. The peer is the connection index of this
NI, taken from the source node. The NI writes its buffer at the end of the
cycle, so the buffer holds the flit one cycle after the router output.

Network interfaces
~~~~~~~~~~~~~~~~~~

``bfy_noc_ni_req #(REQ_P, NX_P, NY_P)`` and ``bfy_noc_ni_mem #(CH_P, NX_P,
NY_P)`` each instantiate one inject unit and one eject unit and connect to
the node router's LOCAL port through ``ni_router_flit`` and
``router_ni_flit``. Their configuration inputs are ``regs_ni_table``,
``regs_ni_period``, ``regs_ni_start``, ``regs_ni_mon_en`` and
``regs_ni_bound``. The requestor NI also takes ``regs_ni_run`` and
``regs_ni_chan_pos``. Both report ``ni_regs_lat``, ``ni_regs_viol_inc``,
``ni_regs_slot`` and ``ni_regs_idle``. The AXI ports of the requestor NI are
``req_ni_*`` in and ``ni_req_*`` out, and those of the memory NI are packed
arrays ``ni_mem_*`` out and ``mem_ni_*`` in, indexed by requestor.

A requestor NI holds, per channel, AR and AW source queues of 2 entries, a
W source queue of 2 flits, and R and B buffers of 4 flits. It has one W
packer and the ID table for the same-ID rule (one channel and a count per
outstanding ID and direction). A memory NI holds, per requestor, AR, AW and
W buffers of 4 flits, an R packer, and R and B source queues of 2 entries.
Queues and buffers use ``bfy_fifo``.

Checker and register file
~~~~~~~~~~~~~~~~~~~~~~~~~

``bfy_noc_check #(NX_P, NY_P)`` takes every table and the period and walks
one (slot, node) pair per cycle after ``regs_check_start``. It marks router
outputs in a bit map of period by router output and checks the connections
after the walk. It is busy for exactly ``P * NUM_NODE_P + 2`` cycles and
pulses ``check_regs_done`` in its last busy cycle with ``check_regs_pass``
and ``check_regs_info``.

``bfy_noc_regs`` sits behind ``bfy_apb_bridge`` with the same request and
response as the controller's ``bfy_regs``. It drives the tables, period,
channel position, run state, monitor enable and bounds, and the start pulse,
which ``bfy_noc_top`` passes through ``NOC_START_STAGES`` (2) register
stages to every NI. It takes idle, the checker result, collisions and the
monitor events, and keeps the error, monitor and interrupt state.

Area
----

The area is in flit-wide registers. The counts below are taken from the
depths and widths of the interface specification, not from synthesis.

.. list-table::
   :header-rows: 1

   * - Item
     - Bits
   * - Router output registers, 12 x 5 x 600
     - 36,000
   * - Inject output registers, 12 x 600
     - 7,200
   * - Memory NI, each: W buffers 8 x 4 x 579, R source queues 8 x 2 x 529,
       R packers 8 x 529, AR and AW buffers 2 x 8 x 4 x 64, B queues
     - about 35,400
   * - Requestor NI, each: R buffers 4 x 4 x 529, W source queues
       4 x 2 x 579, W packer 579, AR and AW queues 2 x 4 x 2 x 64, B buffers
     - about 14,800

That is about 142,000 bits in the four memory NIs and about 118,000 in the
eight requestor NIs. No single array reaches 4,096 bits (the largest, one
connection's W buffer, holds 2,316), so every buffer is built from flops.
One hop per cycle leaves most of the 2.727 ns cycle for the link wire
between routers.
