Butterfly NoC interface specification
=====================================

The Butterfly NoC connects eight AXI4 requestors to the four Butterfly-DMC
channels of the SoC and gives every flow a worst-case latency bound. It is a
4 by 3 mesh of bufferless routers. Every network interface (NI) injects a
flit only in the slots that its slot table reserves for a connection, and
the tables are checked so that no two flits ever meet on a router output. A
flit that has been sent never waits in the network. Its latency is its wait
for a slot plus a fixed path delay.

Every requestor owns one AXI4 port on each controller, so the controller's
private-bank guarantee and the NoC's per-flow guarantee compose into an
end-to-end bound (see End-to-end bound).

This document specifies what is seen at the ports, the registers and the
observation points listed at the end. You can verify the block from it
without reading the RTL.

Time and numbering
------------------

``clk`` runs at 366.7 MHz, the controllers' core clock. A *cycle* is one
``clk`` period, and cycles are numbered from an arbitrary origin. A cycle
``c`` is *the cycle of* an AXI handshake when VALID and READY are both high
at the rising edge that ends cycle ``c``. A register or output *holds* a
value in cycle ``c`` when it carries it between the edge that begins cycle
``c`` and the edge that ends it.

Requestor ``q`` is 0 to 7 and channel ``ch`` is 0 to 3. Connection
``c = 4 q + ch`` joins requestor ``q`` and channel ``ch`` (32 connections).
Each connection has a request flow ``c`` (requestor to memory node) and a
response flow ``32 + c`` (memory node to requestor), 64 flows in all.

Ports
-----

Clocks, resets and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 366.7 MHz
   * - ``rst_n``
     - in
     - 1
     - Core reset, active low, asserted asynchronously
   * - ``pclk``
     - in
     - 1
     - APB clock, up to 200 MHz
   * - ``presetn``
     - in
     - 1
     - APB reset, active low, asserted asynchronously
   * - ``irq``
     - out
     - 1
     - Interrupt, level, in the ``clk`` domain

Requestor ports
~~~~~~~~~~~~~~~

There are eight AXI4 slave ports. Every signal is a packed array indexed by
the requestor, so ``req_arvalid[q]`` belongs to requestor ``q``.

.. list-table::
   :header-rows: 1

   * - Channel
     - Signals (width per requestor)
   * - AW
     - ``req_awid`` (6), ``req_awaddr`` (35), ``req_awlen`` (8),
       ``req_awsize`` (3), ``req_awburst`` (2), ``req_awlock``,
       ``req_awcache`` (4), ``req_awprot`` (3), ``req_awqos`` (4),
       ``req_awvalid`` in, ``req_awready`` out
   * - W
     - ``req_wdata`` (128), ``req_wstrb`` (16), ``req_wlast``,
       ``req_wvalid`` in, ``req_wready`` out
   * - B
     - ``req_bid`` (6), ``req_bresp`` (2), ``req_bvalid`` out,
       ``req_bready`` in
   * - AR
     - ``req_arid`` (6), ``req_araddr`` (35), ``req_arlen`` (8),
       ``req_arsize`` (3), ``req_arburst`` (2), ``req_arlock``,
       ``req_arcache`` (4), ``req_arprot`` (3), ``req_arqos`` (4),
       ``req_arvalid`` in, ``req_arready`` out
   * - R
     - ``req_rid`` (6), ``req_rdata`` (128), ``req_rresp`` (2),
       ``req_rlast``, ``req_rvalid`` out, ``req_rready`` in

Controller ports
~~~~~~~~~~~~~~~~

There are 32 AXI4 master ports, one per connection. Master port
``k = 8 ch + q`` drives AXI port ``q`` of the controller of channel ``ch``,
so ports 0 to 7 go to the controller of channel 0, ports 8 to 15 to channel
1, and so on. You connect ``mem_*[8 ch + q]`` to port ``axiQ_*`` of
controller ``ch``.

.. list-table::
   :header-rows: 1

   * - Channel
     - Signals (width per port)
   * - AW
     - ``mem_awid`` (6), ``mem_awaddr`` (33), ``mem_awlen`` (8),
       ``mem_awsize`` (3), ``mem_awburst`` (2), ``mem_awlock``,
       ``mem_awcache`` (4), ``mem_awprot`` (3), ``mem_awqos`` (4),
       ``mem_awvalid`` out, ``mem_awready`` in
   * - W
     - ``mem_wdata`` (128), ``mem_wstrb`` (16), ``mem_wlast``,
       ``mem_wvalid`` out, ``mem_wready`` in
   * - B
     - ``mem_bid`` (6), ``mem_bresp`` (2), ``mem_bvalid`` in,
       ``mem_bready`` out
   * - AR
     - ``mem_arid`` (6), ``mem_araddr`` (33), ``mem_arlen`` (8),
       ``mem_arsize`` (3), ``mem_arburst`` (2), ``mem_arlock``,
       ``mem_arcache`` (4), ``mem_arprot`` (3), ``mem_arqos`` (4),
       ``mem_arvalid`` out, ``mem_arready`` in
   * - R
     - ``mem_rid`` (6), ``mem_rdata`` (128), ``mem_rresp`` (2),
       ``mem_rlast``, ``mem_rvalid`` in, ``mem_rready`` out

APB4 register port
~~~~~~~~~~~~~~~~~~

The register port is the controller's APB4 port with the same signals and
bridge.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
     - APB4 control
   * - ``apb_paddr``
     - in
     - 12
     - Byte address, bits 1:0 ignored
   * - ``apb_pwdata``
     - in
     - 32
     - Write data
   * - ``apb_pstrb``
     - in
     - 4
     - Must be ``4'hF`` on a write
   * - ``apb_pprot``
     - in
     - 3
     - Ignored
   * - ``apb_prdata``
     - out
     - 32
     - Read data
   * - ``apb_pready``
     - out
     - 1
     - Transfer complete
   * - ``apb_pslverr``
     - out
     - 1
     - Transfer error

Node map
--------

Node ``n = 4 y + x`` sits at column ``x`` (0 to 3) and row ``y`` (0 to 2,
row 0 at the top). Row 1 is the memory row. East is ``x + 1`` and south is
``y + 1``.

.. list-table::
   :header-rows: 1

   * - Row
     - Nodes
     - NI at node ``4 y + x``
   * - 0
     - 0 to 3
     - Requestor NI of requestor ``q = x``
   * - 1
     - 4 to 7
     - Memory NI of channel ``ch = x``
   * - 2
     - 8 to 11
     - Requestor NI of requestor ``q = 4 + x``

Each node has one router and one NI.

``bfy_noc_top`` also builds as a 2 by 2 mesh (parameters ``NX_P`` and
``NY_P`` set to 2), the size for the formal proofs. It follows every rule of
this document with 2 requestors, 2 channels and 4 nodes. Requestors 0 and 1
sit at nodes 0 and 1 on row 0, and the memory NIs of channels 0 and 1 at
nodes 2 and 3 on row 1. Connection ``c = 2 q + ch`` has the request flow
``c`` and the response flow ``4 + c``, and master port ``k = 2 ch + q``
drives AXI port ``q`` of controller ``ch``. With ``N = 4`` nodes the
checker walk takes ``4 P + 2`` cycles. A ``TABLE`` entry that names a peer
above 1 is outside the field's range at every node. ``VIOL_BITS0`` holds
flows 0 to 7, and ``VIOL_BITS1``, the ``TABLE`` words of nodes 4 to 11 and
the ``BOUND``, ``MAXLAT`` and ``VIOL_CNT`` words of flows 8 to 63 address
no register. Its reset schedule is given in Connections, paths and the
reset schedule and in Registers, and its channel decode in Address decode.

Router
------

A router has five ports, numbered LOCAL 0, EAST 1, WEST 2, SOUTH 3 and
NORTH 4. Input ``p`` of a router comes from the output of the neighbour in
direction ``p`` that points back (the east input is the east neighbour's
WEST output), and the local input is the node's NI. Every output is a
register of one flit, so a flit spends exactly one cycle in each router.

A flit is routed XY: toward its destination column first, then toward its
row, then to LOCAL.

When two or more flits would hold one output in the same cycle, which a
checked schedule never causes, the output takes the flit of the lowest input
number and the others are lost. ``ERR.COLL`` is set (see Registers). A lost
flit loses its payload and the credits it carried, and the transactions and
sub-channels concerned may never complete. Only a core reset recovers them.

Flits
-----

A flit is one whole packet of 600 bits and a link carries one flit per cycle
in each direction. Bit 599 is the most significant.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Width
     - Meaning
   * - 599
     - ``valid``
     - 1
     - The flit exists. When ``valid`` is 0 the other bits carry no meaning
       (a router output keeps the fields of its last flit).
   * - 598:596
     - ``kind``
     - 3
     - 0 credit only, 1 AR, 2 AW, 3 W, 4 R, 5 B
   * - 595:594
     - ``dst_x``
     - 2
     - Destination column
   * - 593:592
     - ``dst_y``
     - 2
     - Destination row
   * - 591:588
     - ``src``
     - 4
     - Source node
   * - 587:579
     - ``credits``
     - 3 x 3
     - Credits returned for the other flow of the connection,
       ``credits[sub]`` in bits ``579 + 3 sub + 2 : 579 + 3 sub``
   * - 578:0
     - ``payload``
     - 579
     - One payload of the kind, in the low bits, the rest zero. All zero
       for a credit-only flit.

The sub-channels are numbered AR 0, AW 1, W 2 in a request flow and R 0,
B 1 in a response flow. A flit of a request flow therefore returns R and B
credits in ``credits[0]`` and ``credits[1]`` (``credits[2]`` is zero), and a
flit of a response flow returns AR, AW and W credits.

Payload bits, counted from bit 0 of the payload field:

.. list-table::
   :header-rows: 1

   * - Kind
     - Width
     - Fields, most significant first
   * - AR, AW
     - 64
     - 63:31 address as the controller sees it (33), 30:25 ID, 24:17 length,
       16:14 size, 13:12 burst, 11 lock, 10:7 cache, 6:4 prot, 3:0 qos
   * - W
     - 579
     - beat ``j`` (0 to 3) in bits ``3 + 144 j + 143 : 3 + 144 j`` with data
       in its upper 128 bits and strobes in its lower 16, 2:1 beat count
       less one, 0 last flit of the burst
   * - R
     - 529
     - beat ``j`` (0 to 3) in bits ``9 + 130 j + 129 : 9 + 130 j`` with data
       in its upper 128 bits and RRESP in its lower 2, 8:3 ID, 2:1 beat
       count less one, 0 last flit of the burst
   * - B
     - 8
     - 7:2 ID, 1:0 BRESP

Beat 0 is the first beat of the flit. Beats above the count are zero.

Schedule and timing
-------------------

Slot tables and slot counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every NI holds a slot table of 32 entries and a slot counter. The period
``P`` (register ``PERIOD``, 1 to 32) is common to all nodes. Entry ``s`` of
node ``n`` either is empty or names a *peer*. At a requestor node the peer
is a channel (0 to 3), and the entry belongs to the request flow of
connection ``4 q + peer``. At a memory node the peer is a requestor (0 to
7), and the entry belongs to the response flow of connection
``4 peer + ch``. Entries ``P`` to 31 are ignored.

The slot counter counts 0, 1, ..., ``P - 1``, 0, ... and advances every
cycle. A counter that reads ``P - 1`` or more reads 0 in the next cycle.
All counters read the same value in every cycle. They read 0 in the first
core cycle after a core reset (see Resets) and are restarted at 0 together
when the NoC is started (see Start, stop and reconfiguration).

Sending a flit
~~~~~~~~~~~~~~

In the cycle in which the slot counter reads ``s - 1`` (mod ``P``), the NI
reads entry ``s`` of its table. If the entry names a peer, the NI chooses
among the eligible heads of that connection's sub-queues in round-robin
order (see Credits and buffers). The flit *is sent in slot s*: the router's
local input holds it in the cycle in which the slot counter reads ``s``.

A flit of a connection with ``h`` links between its source and destination
node holds the output register of router ``k`` of its path (``k = 0`` the
source node's router, ``k = h`` the destination's, whose LOCAL output it
takes) in cycle ``s + k + 1``. The destination NI writes it into its buffer
at the end of cycle ``s + h + 1``, so the buffer holds it, and credits it
carries count at the destination node, from cycle ``s + D`` with the *path
delay* ``D = h + 2``. Every count in this document that involves a slot
``s`` uses the cycle in which the flit is sent, so ``s + D`` is a cycle, not
a slot.

Two flits *collide* when they would hold one router output in cycles that
are equal modulo ``P``.

Connections, paths and the reset schedule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The request and response paths of a connection cross the same number of
links, ``h = |x_q - ch| + 1``, so ``D = |x_q - ch| + 3`` (3 to 6). The reset
schedule has period 32 and gives every flow three slots. Its tables, period
and flow bounds are the package constants ``NOC_TABLE_RESET``,
``NOC_PERIOD_RESET`` and ``NOC_BOUND_RESET``, generated by
``scripts/noc_schedule.py``. The table lists them by connection. *Request
slots* are slots of the requestor node's table, *response slots* of the
memory node's table, and the bounds are defined in Flow bound and monitor.

.. list-table:: Connections and the reset schedule
   :header-rows: 1

   * - ``c``
     - ``q``
     - ``ch``
     - Requestor node
     - Memory node
     - Master port
     - ``h``
     - ``D``
     - Request slots
     - Response slots
     - Request bound
     - Response bound
   * - 0
     - 0
     - 0
     - 0
     - 4
     - 0
     - 1
     - 3
     - 10, 21, 31
     - 4, 14, 25
     - 35
     - 25
   * - 1
     - 0
     - 1
     - 0
     - 5
     - 8
     - 2
     - 4
     - 8, 19, 29
     - 10, 21, 31
     - 36
     - 26
   * - 2
     - 0
     - 2
     - 0
     - 6
     - 16
     - 3
     - 5
     - 5, 16, 26
     - 3, 14, 25
     - 37
     - 27
   * - 3
     - 0
     - 3
     - 0
     - 7
     - 24
     - 4
     - 6
     - 2, 13, 24
     - 4, 15, 25
     - 38
     - 28
   * - 4
     - 1
     - 0
     - 1
     - 4
     - 1
     - 2
     - 4
     - 5, 16, 27
     - 2, 12, 23
     - 36
     - 26
   * - 5
     - 1
     - 1
     - 1
     - 5
     - 9
     - 1
     - 3
     - 3, 14, 25
     - 4, 15, 25
     - 35
     - 25
   * - 6
     - 1
     - 2
     - 1
     - 6
     - 17
     - 2
     - 4
     - 2, 13, 24
     - 10, 20, 31
     - 36
     - 26
   * - 7
     - 1
     - 3
     - 1
     - 7
     - 25
     - 3
     - 5
     - 0, 11, 22
     - 8, 18, 29
     - 37
     - 27
   * - 8
     - 2
     - 0
     - 2
     - 4
     - 2
     - 3
     - 5
     - 0, 11, 21
     - 8, 19, 29
     - 37
     - 27
   * - 9
     - 2
     - 1
     - 2
     - 5
     - 10
     - 2
     - 4
     - 5, 15, 26
     - 5, 16, 26
     - 36
     - 26
   * - 10
     - 2
     - 2
     - 2
     - 6
     - 18
     - 1
     - 3
     - 9, 19, 30
     - 9, 19, 30
     - 35
     - 25
   * - 11
     - 2
     - 3
     - 2
     - 7
     - 26
     - 2
     - 4
     - 3, 13, 24
     - 3, 14, 24
     - 36
     - 26
   * - 12
     - 3
     - 0
     - 3
     - 4
     - 3
     - 4
     - 6
     - 2, 13, 24
     - 9, 20, 30
     - 38
     - 28
   * - 13
     - 3
     - 1
     - 3
     - 5
     - 11
     - 3
     - 5
     - 5, 15, 26
     - 3, 14, 24
     - 37
     - 27
   * - 14
     - 3
     - 2
     - 3
     - 6
     - 19
     - 2
     - 4
     - 10, 21, 31
     - 5, 16, 27
     - 36
     - 26
   * - 15
     - 3
     - 3
     - 3
     - 7
     - 27
     - 1
     - 3
     - 1, 12, 23
     - 0, 10, 21
     - 35
     - 25
   * - 16
     - 4
     - 0
     - 8
     - 4
     - 4
     - 1
     - 3
     - 9, 20, 30
     - 1, 11, 22
     - 35
     - 25
   * - 17
     - 4
     - 1
     - 8
     - 5
     - 12
     - 2
     - 4
     - 3, 14, 25
     - 1, 11, 22
     - 36
     - 26
   * - 18
     - 4
     - 2
     - 8
     - 6
     - 20
     - 3
     - 5
     - 10, 21, 31
     - 1, 12, 23
     - 37
     - 27
   * - 19
     - 4
     - 3
     - 8
     - 7
     - 28
     - 4
     - 6
     - 4, 15, 26
     - 6, 16, 27
     - 38
     - 28
   * - 20
     - 5
     - 0
     - 9
     - 4
     - 5
     - 2
     - 4
     - 10, 21, 31
     - 5, 16, 27
     - 36
     - 26
   * - 21
     - 5
     - 1
     - 9
     - 5
     - 13
     - 1
     - 3
     - 0, 11, 22
     - 8, 18, 29
     - 35
     - 25
   * - 22
     - 5
     - 2
     - 9
     - 6
     - 21
     - 2
     - 4
     - 9, 20, 30
     - 8, 18, 29
     - 36
     - 26
   * - 23
     - 5
     - 3
     - 9
     - 7
     - 29
     - 3
     - 5
     - 4, 15, 26
     - 1, 12, 23
     - 37
     - 27
   * - 24
     - 6
     - 0
     - 10
     - 4
     - 6
     - 3
     - 5
     - 6, 17, 27
     - 7, 18, 28
     - 37
     - 27
   * - 25
     - 6
     - 1
     - 10
     - 5
     - 14
     - 2
     - 4
     - 0, 11, 22
     - 7, 17, 28
     - 36
     - 26
   * - 26
     - 6
     - 2
     - 10
     - 6
     - 22
     - 1
     - 3
     - 5, 16, 26
     - 4, 15, 26
     - 35
     - 25
   * - 27
     - 6
     - 3
     - 10
     - 7
     - 30
     - 2
     - 4
     - 10, 20, 31
     - 9, 20, 31
     - 36
     - 26
   * - 28
     - 7
     - 0
     - 11
     - 4
     - 7
     - 4
     - 6
     - 0, 11, 22
     - 0, 10, 21
     - 38
     - 28
   * - 29
     - 7
     - 1
     - 11
     - 5
     - 15
     - 3
     - 5
     - 8, 19, 29
     - 2, 13, 23
     - 37
     - 27
   * - 30
     - 7
     - 2
     - 11
     - 6
     - 23
     - 2
     - 4
     - 1, 12, 23
     - 7, 17, 28
     - 36
     - 26
   * - 31
     - 7
     - 3
     - 11
     - 7
     - 31
     - 1
     - 3
     - 10, 20, 31
     - 7, 17, 28
     - 35
     - 25

In the reset schedule no two slots of one flow are more than 11 slots
apart. The reset values of the ``TABLE`` registers are given in Registers.
If the package and this table ever differ, ``python3 scripts/noc_schedule.py
--check`` reports it and the package holds.

The reset schedule of the 2 by 2 mesh has period 5 (``PERIOD`` resets to 5)
and gives every flow one slot. Its tables, period and flow bounds are the
register file constants ``TABLE_RESET_2X2``, ``PERIOD_RESET_2X2`` and
``BOUND_RESET_2X2``, and ``python3 scripts/noc_schedule.py --nx 2 --ny 2
--period 5 --slots 1`` prints the same tables.

.. list-table:: Connections of the 2 by 2 mesh and its reset schedule
   :header-rows: 1

   * - ``c``
     - ``q``
     - ``ch``
     - Requestor node
     - Memory node
     - Master port
     - ``h``
     - ``D``
     - Request slots
     - Response slots
     - Request bound
     - Response bound
   * - 0
     - 0
     - 0
     - 0
     - 2
     - 0
     - 1
     - 3
     - 4
     - 2
     - 18
     - 13
   * - 1
     - 0
     - 1
     - 0
     - 3
     - 2
     - 2
     - 4
     - 2
     - 4
     - 19
     - 14
   * - 2
     - 1
     - 0
     - 1
     - 2
     - 1
     - 2
     - 4
     - 2
     - 1
     - 19
     - 14
   * - 3
     - 1
     - 1
     - 1
     - 3
     - 3
     - 1
     - 3
     - 0
     - 0
     - 18
     - 13

Address decode
--------------

The channel of a burst is given by two bits of its start address,
``ch = addr[pos + 1 : pos]``, where ``pos`` is the value of ``CHAN_POS``
(12 to 33, reset 12). Because ``pos`` is 12 or more, a burst that keeps the
AXI 4 KB rule never spans two channels. The controller sees the 33-bit
address ``{addr[34 : pos + 2], addr[pos - 1 : 0]}`` on ``mem_araddr`` or
``mem_awaddr``. Every other AR and AW field reaches the controller
unchanged. Every address reaches a channel, and the NoC makes no decode
error.

In the 2 by 2 mesh ``addr[pos + 1]`` is ignored, so ``ch = addr[pos]``, and
both bits are still removed from the controller address.

AXI behaviour
-------------

Acceptance
~~~~~~~~~~

A requestor NI keeps up to 16 read and 16 write bursts outstanding, over all
channels together. For this limit and for the same-ID rule, a read burst
counts as outstanding from its AR handshake through the cycle in which its
last R beat is handed to the master, and a write burst from its AW handshake
through the cycle in which its B is handed to the master. From the next
cycle it no longer counts.

An AR is accepted (``req_arready`` high) in cycle ``a`` when all of the
following hold in that cycle:

* the core is out of reset and the NI is open (running, or stopped under the
  exception in Stop and drain);
* fewer than 16 read bursts are outstanding;
* no read burst with the same ARID is outstanding at another channel;
* the AR source queue of the decoded connection has a free entry.

An AW is accepted under the same rules with the write count, AWID, the AW
source queue, and no AW accepted while the NoC is stopped. ``req_arready``
and ``req_awready`` depend on the address and ID presented, which AXI
allows. A request waiting for one of these conditions does not block the
other direction.

The same-ID rule keeps every ID of one direction on one channel at a time,
so responses of one ID return in request order. Bursts with one ID to one
channel may be outstanding together.

W steering and packing
~~~~~~~~~~~~~~~~~~~~~~

W beats belong to the accepted AW bursts in AW order and go to the channel
of their burst. ``req_wready`` is low for a beat whose burst's AW has not
been accepted, so the master may present W before AW and waits. The NI
packs the beats of one burst four to a flit: a flit closes at the fourth
beat or at the beat with WLAST. A beat that closes a flit is accepted only
when the W source queue of its connection has a free entry. A burst ends at
its WLAST beat, which the master must place at beat ``AWLEN + 1`` as AXI
requires. The NI has one W packer, so W beats of the next burst wait until
the flit of the previous burst has closed.

Memory side
~~~~~~~~~~~

Each master port has its own AR, AW and W buffers (4 flits each) and drives
its controller port as follows.

* An AR or AW at the head of its buffer is presented on ``mem_arvalid`` or
  ``mem_awvalid`` from the cycle in which the buffer holds it (``s + D``).
  Its entry is freed in the cycle of the handshake.
* The W flit at the head of the W buffer is presented from the cycle in
  which the buffer holds it, one beat per cycle while ``mem_wready`` is high,
  with its strobes, and ``mem_wlast`` on the last beat of a flit whose
  ``last`` bit is set. Its entry is freed in the cycle of its last beat's
  handshake, and the next flit's first beat follows in the next cycle.
* R beats are packed four to a flit, and a flit closes at its fourth beat,
  at RLAST, or before a beat whose RID differs from the open flit's, so the
  beats of one flit always share one RID. The R source queue holds 2 flits
  and the open flit is packed in place in its entry. ``mem_rready`` is low
  while the queue holds two closed flits, and while it holds one closed
  flit and the open one and the presented ``mem_rid`` differs from the open
  flit's. Otherwise it is high. A controller port returns whole bursts in
  AR order, so the RID condition only matters for a slave that interleaves
  read data.
* ``mem_bready`` is high while the connection's B source queue has a free
  entry.

A controller that holds a ready low delays only its own connection.

Response return
~~~~~~~~~~~~~~~

Each requestor NI holds an R buffer and a B buffer of 4 flits per channel.
It returns R one flit at a time. When the R port is free it takes the flit
at the head of the next channel in round-robin order that has one (channel
0 first after reset, then the search starts after the last winner). The
flit's beats are presented on consecutive cycles while ``req_rready`` is
high, with RID, RRESP per beat and ``req_rlast`` on the last beat of a flit
whose ``last`` bit is set. The port is free again in the cycle after the
last beat's handshake. A flit that the buffer holds from cycle ``y``
presents its first beat in cycle ``y`` when the port is free and the
round-robin choice falls on its channel. Bursts of different channels
therefore interleave at flit boundaries, which AXI allows because they have
different IDs.

B responses return the same way, one B per handshake, in round-robin order
over the channels. An R buffer entry is freed in the cycle of its flit's
last beat handshake, a B entry in the cycle of its handshake.

Ordering and same-address outcome
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Within one connection, ARs reach the controller in AR order, AWs in AW
order, and W beats in AW order. R flits of one connection return in the
order the controller sent them, and so do B responses.

The NoC keeps no order between a requestor's reads and writes. The AR and
AW source queues of a connection are independent, and a read accepted after
a write's AW may reach the controller before that write, or before its W
data, and then return the old data. A master that needs a read to see its
own earlier write must wait for the write's B before it issues the AR.
Requests of one requestor to different channels are not ordered.

Two requestors never reach one DRAM location, because every requestor has
its own port and private banks at each controller.

Error responses
~~~~~~~~~~~~~~~

The NoC makes no AXI error response of its own. RRESP of every beat and
BRESP reach the master unchanged, so a master sees SLVERR or DECERR exactly
where its controller gave it, with the data the controller returned.

Credits and buffers
-------------------

A connection's request flow has the sub-channels AR, AW and W and its
response flow R and B. Each sub-channel has its own source queue of 2 flits
at the sending NI, its own destination buffer of 4 flits at the receiving
NI, and a credit counter at the sender that starts at 4. A requestor NI
also has one W packer, and a memory NI one R packer per connection.

* A head is *eligible* in cycle ``t`` when its sub-queue holds it in ``t``
  and the sub-channel's credit counter is above zero in ``t``.
* A head chosen in cycle ``t`` leaves its source queue and takes one credit
  at the end of ``t``, so a request or beat presented to a full queue in
  cycle ``t`` still waits.
* A buffer entry is freed in the cycle of its last AXI handshake (see Memory
  side and Response return). The credit is *owed* from the next cycle.
* Every flit of a connection, payload or credit only, carries in
  ``credits[sub]`` every credit owed for each sub-channel of the other flow
  that was owed in its decision cycle, and the owed count drops by that
  amount. The credits count at the other NI from cycle ``s + D`` of the
  carrying flit.
* In a slot of a connection without an eligible head, the NI sends a
  credit-only flit if it owes credits to that connection, and nothing
  otherwise.
* Each connection keeps its own round-robin order over its sub-channels
  (AR, AW, W or R, B, starting with AR or R after reset). In a slot of the
  connection the NI picks the first eligible head in that order, and the
  order moves past the winner.

Under the reset schedule, a connection whose consumer is always ready never
waits for a credit, as long as its NI serves no other connection at that
moment. The consumer is the controller port for AR, AW and W and the
master's R and B port for R and B. ``scripts/noc_schedule.py`` checks this
rule for every flow and sub-channel, and at most 3 credits are needed. The
reset schedule of the 2 by 2 mesh needs up to 4, all that a sub-channel
has. A master that reads from several channels at once can receive more R
data than its port returns, so its flits then wait for credits. The
end-to-end bound covers that wait.

Flow bound and monitor
----------------------

Latency of a flit
~~~~~~~~~~~~~~~~~

The age of an eligible head is 0 in the first cycle it is eligible and rises
by 1 in every cycle it stays unsent. A head chosen in cycle ``t`` is sent in
slot ``t + 1``. Its *latency* is its age in ``t`` plus ``1 + D``, the time
from its first eligible cycle to the first cycle its destination buffer
holds it.

Flow bound
~~~~~~~~~~

Let ``m`` be 3 for a request flow and 2 for a response flow. The bound of a
flow is

``B = max over cycles e of (S_m(e) - e) + D``

where ``S_m(e)`` is the cycle of the ``m``-th slot of the flow at or after
``e + 1``. Round robin sends an eligible head no later than the ``m``-th
slot of its connection, because each other sub-queue can win at most one
slot first, and no other connection can take those slots. A flit therefore
never exceeds its flow's bound unless a collision occurs. ``BOUND[f]`` holds
the bound that the monitor uses. Its reset value is the reset schedule's
bound, and you write new values after loading another schedule.

Violations
~~~~~~~~~~

Let ``T = BOUND[f] - D`` for a flow ``f`` with path delay ``D``, or 0 when
``BOUND[f]`` is ``D`` or less. A head is counted once as a violation in the
cycle in which its age equals ``T`` while it is still unsent, whether or not
it is chosen in that cycle. A flit whose latency exceeds ``BOUND[f]`` is
thus counted exactly once, and a flit within the bound never. The compare in
cycle ``t`` uses the ``BOUND`` value held in cycle ``t``. Ages and latencies
saturate at 4095. When several heads of one flow reach ``T`` in one cycle,
``VIOL_CNT`` rises by their number.

Monitor registers
~~~~~~~~~~~~~~~~~

``CTRL.MON_EN`` gates the monitor. While it is clear in the cycle of an
event, the event changes no register. Events change the registers as
follows.

.. list-table::
   :header-rows: 1

   * - Event in cycle ``t``
     - Registers changed from ``t + 2``
   * - A head reaches its violation age
     - ``VIOL_CNT[f]`` rises, saturating at 65535, and bit ``f`` of
       ``VIOL_BITS`` is set
   * - A head is chosen (sent in slot ``t + 1``)
     - ``MAXLAT[f]`` is raised to its latency if larger

``CTRL.MON_CLEAR`` clears ``MAXLAT``, ``VIOL_CNT`` and ``VIOL_BITS`` at the
end of the core cycle of its write. An update that lands in the same cycle
is kept.

End-to-end bound
----------------

The end-to-end bound of an access composes the NoC flow bounds, the fixed NI
delays and the controller's latency bound. The controller side is taken from
the *Butterfly-DMC interface specification*: an access's latency runs from
its start to its completion (sections Command generation, Read data, Write
data and Latency and the monitor), a read line becomes ready 1 cycle after
its AR handshake and enters its command generator 2 cycles after it enters
the port stream (section Port stream), and R and B responses follow
completion (section Responses).

Fixed NI delays
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Step
     - Delay
   * - AR or AW handshake at a requestor port in cycle ``a``
     - The request is in its source queue from ``a + 1``
   * - W beat that closes a flit in cycle ``w``
     - The W flit is in its source queue from ``w + 1``
   * - AR, AW or W flit held by its memory NI buffer from cycle ``x`` at
       the buffer head
     - ``mem_arvalid``, ``mem_awvalid`` or the first ``mem_wvalid`` in
       cycle ``x``
   * - R beat that closes a flit, or a B, handshaken at a master port in
       cycle ``r``
     - The R or B flit is in its source queue from ``r + 1``
   * - R flit held by the requestor's R buffer from cycle ``y``
     - First beat in cycle ``y`` if the R port is free and round robin picks
       its channel, the next flit in the cycle after the last beat's
       handshake
   * - B held by the requestor's B buffer from cycle ``y``
     - ``req_bvalid`` in cycle ``y`` if the B port is free and round robin
       picks its channel

Read bound
~~~~~~~~~~

Take a read burst ``R`` of requestor ``q`` to channel ``ch`` (connection
``c``), accepted at the requestor port in cycle ``a``. The bound holds when:

* the master holds ``req_rready`` high;
* the controller is initialized and neither draining nor reconfiguring, and
  requestor ``q`` has at most 8 read and 8 write bursts outstanding on
  channel ``ch``, whose lines fit the controller's 8-line read-return and
  write buffers, so that the controller port is ready for every AR, AW and W
  beat the memory NI presents;
* every ``BOUND`` register of the NoC holds the bound of the running
  schedule, and the controller's bounds cover the accesses counted below.

The last R beat of ``R`` is handed to the master no later than cycle
``a + T_rd``, with

``T_rd = B_req + A (B_req - D) + 3 + Σ_(l in L) K(l) + 4 + n_line + B_rsp + F S + 4 (N_ch - 1) + n_flit``

.. list-table::
   :header-rows: 1

   * - Term
     - Meaning
   * - ``B_req``, ``B_rsp``
     - Request and response bound of connection ``c``
   * - ``D``
     - Path delay of connection ``c``
   * - ``A``
     - ARs of connection ``c`` ahead of ``R`` in its AR source queue in
       cycle ``a + 1`` (0 or 1)
   * - ``L``
     - The lines of ``R`` and of every other access of requestor ``q`` on
       channel ``ch`` that enters the controller's port stream before the
       last line of ``R`` and has not completed when the AR of ``R`` is
       handshaken at the controller
   * - ``K(l)``
     - The controller's bound for line ``l``, the ``BOUND`` value of its
       requestor and class
   * - ``n_line``
     - Beats of the last line of ``R`` (4 for 16-byte beats)
   * - ``F``
     - Response flits of connection ``c`` that precede the last flit of
       ``R``: the earlier flits of ``R``, and every R or B flit of an
       earlier burst of connection ``c`` whose last beat or B is handed to
       the master after cycle ``a - G - D - 1``
   * - ``G``
     - Largest distance between consecutive request slots of connection
       ``c`` (11 in the reset schedule)
   * - ``S``
     - ``max(B_rsp - D, 4 N_ch, ceil((2 D + 4 N_ch + G) / 4))``, the longest
       time one response flit of the connection can hold up the next: its
       slot wait, its turn at the R port, or the credit loop of 4 buffer
       entries
   * - ``N_ch``
     - Number of channels, 4
   * - ``n_flit``
     - Beats of the last R flit of ``R`` (1 to 4)

The terms follow the flit. The AR is in its source queue at ``a + 1`` and
in the memory NI's AR buffer no later than ``a + 1 + B_req`` (plus one slot
wait per AR ahead), where the controller takes it at once. The last line of
``R`` completes no later than 3 cycles after that handshake plus the
controller bounds of the lines it waits for, because each line starts no
later than its predecessor's RD or WR. Its first beat follows 4 cycles after
completion, and the flit closes ``n_line`` beats later. The flit is in the
requestor's R buffer ``B_rsp`` cycles after it becomes a head, after at most
``S`` more for each response flit ahead of it. At the R port it waits for at
most one flit of each other channel, each of at most 4 beats, and then its
own ``n_flit`` beats are handed over.

The R port term ``4 (N_ch - 1)`` is the fix of the review case in which a
long burst on one channel held a short burst of another channel for its whole
length. Under flit round robin a one-flit burst on channel 0 waits for at
most one flit of each of channels 1 to 3, whatever their burst lengths.

Write bound
~~~~~~~~~~~

Take a write burst ``W`` of connection ``c`` whose AW is handshaken in cycle
``a`` and whose WLAST beat is handshaken in cycle ``w``, under the same
conditions with ``req_bready`` high. Its B is handed to the master no later
than cycle ``max(a, w) + T_wr``, with

``T_wr = B_req + A (B_req - D) + n_flit + 3 + Σ_(l in L) K(l) + 2 + B_rsp + F S + (N_ch - 1)``

where ``A`` counts the request flits of connection ``c`` ahead of the last W
flit of ``W`` in its W source queue (0 or 1), ``n_flit`` is the number of
beats of that flit, ``L`` the lines of ``W`` and of the accesses of
requestor ``q`` on channel ``ch`` that enter the port stream before its last
line and have not completed when its AW is handshaken at the controller,
and ``F`` the response flits of connection ``c`` ahead of its B, counted as
for a read. The last W flit is in the memory NI buffer ``B_req`` cycles
after ``max(a, w) + 1`` and its beats go out on consecutive cycles. The last
write line is ready in the cycle after its last beat, enters the command
generator 2 cycles later, and completes within the controller bounds. B
follows in the next cycle and enters the B source queue one cycle after its
handshake. The B port waits for at most one B of each other channel.

Worked example
~~~~~~~~~~~~~~

Requestor 1 reads one aligned 64-byte line (4 beats of 16 bytes) from
channel 1 under the reset schedule and nothing else of requestor 1 is in
flight on channel 1. Connection 5 has ``D = 3``, ``B_req = 35``,
``B_rsp = 25`` and ``G = 11``. ``A = 0``, ``F = 0``, ``n_line = 4``,
``n_flit = 4``, and ``L`` holds the one line of the read, with the
controller's closed-read bound ``K``. With ``K = 235`` cycles, the
closed-read bound that the controller's bound calculator gives for
requestor 1 with its reset parameter set:

``T_rd = 35 + 0 + 3 + 235 + 4 + 4 + 25 + 0 + 12 + 4 = 322`` cycles.

If requestor 1 had two earlier one-flit reads on channel 1 still in flight,
each adds ``S = max(22, 16, ceil(33 / 4)) = 22`` cycles for its R flit and
``K`` of its line to ``T_rd``. A one-line write of requestor 1 to channel 1
with the closed-write bound ``K = 227`` gives
``T_wr = 35 + 0 + 4 + 3 + 227 + 2 + 25 + 0 + 3 = 299`` cycles after the
later of its AW and its WLAST beat.

Start, stop and reconfiguration
-------------------------------

Register writes
~~~~~~~~~~~~~~~

An APB transfer reaches the core through the APB crossing and is performed
there in one ``clk`` cycle, its *core cycle* ``W``. A write takes effect at
the end of ``W``, so its new values hold from ``W + 1``, and a read returns
the values held in ``W``. ``W`` lies after the first ``clk`` cycle in which
``apb_psel`` is high for the transfer and no later than the cycle of its
completion. Every time below counts from ``W``.

Stop and drain
~~~~~~~~~~~~~~

A ``CTRL`` write with ``RUN`` 0 stops the NoC at once, and ``CTRL.RUN`` and
``STATUS.RUNNING`` read 0 from ``W + 1``. From ``W + 1``:

* ``req_awready`` is low on every port;
* ``req_wready`` follows its usual rules, so accepted write bursts finish;
* ``req_arready`` is low, except at a requestor NI that holds an accepted
  AW whose W data is incomplete, where ARs are accepted as usual, because
  the master may need read data to produce that W data;
* every flow keeps sending by the schedule, and owed credits keep returning,
  on credit-only flits where no payload is left.

The AR exception lasts from the handshake of the AW to the handshake of the
last W beat of its burst at the requestor port, even while the last W flit
still waits in its source queue. An AR accepted under it counts toward the
outstanding limit and the same-ID rule like any other, and the drain waits
for its data.

``STATUS.IDLE`` is set when nothing is outstanding at any port, every
source queue, packer and buffer is empty, every credit counter is back at 4
with no credit owed, no router output holds a flit, and the checker is not
busy. It reads these conditions as they held in the previous cycle. With no
head and no credit owed, an NI sends nothing. While stopped and idle, the
NoC therefore holds no state that a new schedule could meet.

Reconfiguration and start
~~~~~~~~~~~~~~~~~~~~~~~~~

``TABLE``, ``PERIOD`` and ``CHAN_POS`` are written only while the NoC is
stopped (``CTRL.RUN`` reads 0) and ``STATUS.IDLE`` is set. A ``CTRL`` write
that sets ``RUN`` while it reads 0 is accepted only while ``STATUS.IDLE`` is
set, because restarting the slot counters with flits in the mesh would let
flits of the old and new phase meet. Such writes at other times end with
PSLVERR and write nothing. A ``CTRL`` write with ``RUN`` 1 while ``RUN``
already reads 1 leaves the run state alone, so you can change the other
``CTRL`` bits while the NoC runs.

An accepted start in core cycle ``W`` clears ``CHECK_INFO`` and starts the
schedule checker. ``STATUS.CHECK_BUSY`` is set in cycles ``W + 1`` to
``E = W + N P + 2``, so the walk takes ``N P + 2`` cycles for period ``P``
and a mesh of ``N`` nodes (12 in the 4 by 3 mesh).

* If the schedule passes, ``CTRL.RUN`` and ``STATUS.RUNNING`` read 1 from
  ``E + 1``. The start reaches every NI through two register stages, and
  every slot counter reads 0 in cycle ``T0 = E + 4``. The requestor ports
  open in ``T0``.
* If it is refused, ``ERR.CHECK`` is set and ``CHECK_INFO`` holds the first
  refused case from ``E + 1``, and the NoC stays stopped.

The walk always runs to its end. A ``CTRL`` write during the walk may
change the other fields with ``RUN`` 0, which does not affect the walk, and
a pass starts the NoC. To stop it again, you write ``RUN`` 0 after
``STATUS.CHECK_BUSY`` has cleared.

Schedule checker
~~~~~~~~~~~~~~~~

The checker walks the tables in slot-major order: for slot 0 to ``P - 1``,
and inside each slot for node 0 to ``N - 1``, one (slot, node) pair per
cycle. For a valid entry naming a peer that exists, it marks every router
output the flit holds, output of router ``k`` of its path in cycle
``(s + k + 1) mod P``. The first mark of an output that is already marked
is a collision, reported with ``KIND`` 1, the slot and connection of the
entry being walked, and the router node and output port of the mark. After
the walk it checks connections 0 to 31 in order, and for each the request
flow before the response flow: the first flow with no slot in its table is
reported with ``KIND`` 2 (no request slot) or 3 (no response slot), its
connection, and slot, node and port zero. A collision found in the walk is
reported ahead of a missing slot.

A connection without slots in both directions is refused because its
credits would never return, and a request accepted on it would never leave
its source queue.

Resets
------

``rst_n`` passes a two-stage reset synchronizer. The core leaves reset on
the second rising ``clk`` edge at which ``rst_n`` is high, and the cycle
that begins at that edge is the *first core cycle* ``R0``.

.. list-table::
   :header-rows: 1

   * - Event
     - Effect
   * - ``rst_n`` asserted
     - Every flit, queue, packer, buffer, credit counter, owed credit and
       outstanding transaction is cleared, and every register takes its
       reset value, the tables, ``PERIOD`` and ``CHAN_POS`` included. Every
       ``req_*ready``, ``req_*valid``, ``mem_*valid``, ``mem_rready`` and
       ``mem_bready`` output is low. ``irq`` is low. Transactions in flight
       are lost, and no response for them is ever returned.
   * - First core cycle ``R0``
     - The NoC runs with the reset schedule, and every slot counter reads
       0. Every ready output is still low in ``R0``, because the ports open
       from a flop and not from the reset itself. An AR or AW presented in
       ``R0`` is accepted in ``R0 + 1`` under the usual rules, is in its
       source queue from ``R0 + 2``, and is sent in the first slot of its
       connection that it can use. ``mem_rready`` and ``mem_bready`` can
       rise from ``R0 + 1`` too.
   * - APB transfer while the core is in reset
     - Completes with PSLVERR, reads zero, writes nothing. This also holds
       after ``rst_n`` is released, until the release has reached the APB
       side (three ``clk`` cycles and about two ``pclk`` cycles). A transfer
       in flight when the core reset is asserted ends with PSLVERR, or
       normally if the core had already answered it.
   * - ``presetn`` asserted
     - The APB transfer in progress is abandoned. A write whose crossing had
       started into the core completes there exactly once, and one that had
       not started is not performed. Traffic runs on.
   * - ``presetn`` released
     - ``apb_pready`` is held low for the first two ``pclk`` cycles, so a
       transfer started in the first cycle waits, then completes normally.

A memory NI cannot tell a late response of its controller from a new one,
so the controllers behind the memory nodes must be reset whenever the NoC
core is reset, with their reset asserted no later than ``rst_n`` and
released no earlier. A master sees every transaction that was outstanding at
the reset end without a response, and must itself be reset or forget them.
After the reset a controller keeps its ports closed until software
initializes it. A request to its channel is accepted while the source queue
and credits of its connection allow and then waits, and ``req_arready`` or
``req_awready`` for that channel drops when the queue is full. Requests to
other channels are unaffected. If a controller is not reset with the NoC,
its responses to transactions from before the reset may reach a master as
responses to later transactions with the same ID, and the NoC does not
detect this.

Registers
---------

Every register is 32 bits wide at a word address. Unused bits read zero and
must be written zero. Access types: RW read-write, RO read-only, W1C write
one to clear, W1P write one to act (reads zero).

An APB transfer ends with PSLVERR, and writes nothing, when it addresses no
register, writes a read-only register, writes with ``apb_pstrb`` other than
``4'hF``, writes a value with a bit set outside its fields, writes a value
outside a field's range, writes a schedule register while it may not be
written, sets ``RUN`` while it may not be set, or when the core is in reset.
The checks are made in this order and the first that fails decides. A
refused ``CTRL`` write writes none of its fields.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4E4F4301
     - Block identification
   * - 0x004
     - ``CTRL``
     - RW
     - 0x00000003
     - 0 ``RUN``, 1 ``MON_EN``, 2 ``MON_CLEAR`` (W1P, reads 0),
       8 ``IE_CHECK``, 9 ``IE_COLL``, 10 ``IE_VIOL``
   * - 0x008
     - ``STATUS``
     - RO
     - 0x00000003
     - 0 ``RUNNING``, 1 ``IDLE``, 2 ``CHECK_BUSY``
   * - 0x00C
     - ``ERR``
     - W1C
     - 0x00000000
     - 0 ``CHECK`` (start refused), 1 ``COLL`` (collision in a router),
       sticky
   * - 0x010
     - ``CHECK_INFO``
     - RO
     - 0x00000000
     - 1:0 ``KIND``, 12:8 ``SLOT``, 19:16 ``NODE``, 22:20 ``PORT``,
       28:24 ``CONN``, the first refused case of the last start
   * - 0x014
     - ``COLL_INFO``
     - RO
     - 0x00000000
     - 3:0 ``NODE``, 6:4 ``PORT``, the first collision since ``ERR.COLL``
       was last clear
   * - 0x018
     - ``PERIOD``
     - RW, schedule
     - 0x00000020
     - 5:0 period, 1 to 32
   * - 0x01C
     - ``CHAN_POS``
     - RW, schedule
     - 0x0000000C
     - 5:0 lower channel bit, 12 to 33
   * - 0x020
     - ``VIOL_BITS0``
     - W1C
     - 0x00000000
     - 31:0 sticky violation of flows 0 to 31
   * - 0x024
     - ``VIOL_BITS1``
     - W1C
     - 0x00000000
     - 31:0 sticky violation of flows 32 to 63
   * - 0x100 + 16 n + 4 w
     - ``TABLE[n][w]``
     - RW, schedule
     - see below
     - Entries ``8 w`` to ``8 w + 7`` of node ``n`` (0 to 11), entry ``j``
       in bits ``4 j + 3 : 4 j``, bit 3 valid and bits 2:0 the peer
   * - 0x200 + 4 f
     - ``BOUND[f]``
     - RW
     - reset schedule
     - 11:0 bound of flow ``f`` (0 to 63), cycles
   * - 0x300 + 4 f
     - ``MAXLAT[f]``
     - RO
     - 0x00000000
     - 11:0 largest latency of a sent flit of flow ``f``, cycles
   * - 0x400 + 4 f
     - ``VIOL_CNT[f]``
     - RO
     - 0x00000000
     - 15:0 violations of flow ``f``, saturating

*Schedule* registers follow the rule of Reconfiguration and start. A
``TABLE`` write with a valid entry whose peer does not exist (a channel
above 3 at a requestor node) is outside the field's range, for entries
past the period too. ``BOUND`` may be written at any time.

``CHECK_INFO.KIND`` is 0 none, 1 collision, 2 no request slot, 3 no
response slot, and ``PORT`` uses the router port numbers. ``COLL_INFO`` is
loaded when ``ERR.COLL`` is set from clear. When several routers report a
collision in the same cycle, it holds the lowest node and, in that node,
the lowest output port.

The reset value of ``BOUND[f]`` is the bound of flow ``f`` in the
connection table (request bound for ``f`` = ``c``, response bound for
``f = 32 + c``, or ``4 + c`` in the 2 by 2 mesh). The reset values of the
tables are:

.. list-table:: TABLE reset values
   :header-rows: 1

   * - Node
     - ``w`` = 0
     - ``w`` = 1
     - ``w`` = 2
     - ``w`` = 3
   * - 0
     - 0x00A00B00
     - 0x00B00809
     - 0x0080900A
     - 0x80900A0B
   * - 1
     - 0x00809A0B
     - 0x09A0B000
     - 0x0B000008
     - 0x0000809A
   * - 2
     - 0x0090B008
     - 0x90B080A0
     - 0x0080A000
     - 0x0A00090B
   * - 3
     - 0x009008B0
     - 0x908B0A00
     - 0xB0A00000
     - 0xA0000908
   * - 4
     - 0xE0D809CF
     - 0x0809CFBA
     - 0x9CFBAE0D
     - 0x0BAED080
   * - 5
     - 0xE0A9BFC0
     - 0x9BF0C80D
     - 0xFC800DEA
     - 0x80DE0A9B
   * - 6
     - 0xF0BE80C0
     - 0xE80C09AD
     - 0xC009ADFB
     - 0x9ADFBE80
   * - 7
     - 0xFC08A0DB
     - 0x8A0D0BE9
     - 0xD0BE09FC
     - 0xE09FC08A
   * - 8
     - 0x000B9000
     - 0xB9000A80
     - 0x00A80000
     - 0xA8000B90
   * - 9
     - 0x000B0009
     - 0xB00098A0
     - 0x098A0000
     - 0x8A000B00
   * - 10
     - 0x08A00009
     - 0x00009B00
     - 0x090B008A
     - 0xB0008A00
   * - 11
     - 0x000000A8
     - 0x000A8B09
     - 0xA80B9000
     - 0xB0900000

.. list-table:: TABLE reset values of the 2 by 2 mesh
   :header-rows: 1

   * - Node
     - ``w`` = 0
     - ``w`` = 1
     - ``w`` = 2
     - ``w`` = 3
   * - 0
     - 0x00080900
     - 0x00000000
     - 0x00000000
     - 0x00000000
   * - 1
     - 0x00000809
     - 0x00000000
     - 0x00000000
     - 0x00000000
   * - 2
     - 0x00000890
     - 0x00000000
     - 0x00000000
     - 0x00000000
   * - 3
     - 0x00080009
     - 0x00000000
     - 0x00000000
     - 0x00000000

Interrupt
~~~~~~~~~

``irq`` is high while ``ERR.CHECK`` and ``CTRL.IE_CHECK``, or ``ERR.COLL``
and ``CTRL.IE_COLL``, or any ``VIOL_BITS`` bit and ``CTRL.IE_VIOL`` are both
set. It is registered, so it follows these bits 1 cycle late.

.. list-table::
   :header-rows: 1

   * - Event
     - Register bit
     - ``irq``
   * - Violation counted in cycle ``t``
     - ``VIOL_BITS`` bit set from ``t + 2``
     - high from ``t + 3``
   * - Flits that would hold one router output in cycle ``t`` (the output
       holds the winner in ``t``)
     - ``ERR.COLL`` and ``COLL_INFO`` from ``t + 1``
     - high from ``t + 2``
   * - Start refused, walk ending in cycle ``E``
     - ``ERR.CHECK`` and ``CHECK_INFO`` from ``E + 1``
     - high from ``E + 2``
   * - W1C write in core cycle ``W`` that clears the last set bit with its
       enable set
     - bit clear from ``W + 1``
     - low from ``W + 2``
   * - ``CTRL`` write of an enable in core cycle ``W``
     - enable changed from ``W + 1``
     - changed from ``W + 2``

A bit that an event sets from ``W + 1`` stays set after a W1C write in cycle
``W``, because a set wins over a clear.

Observation points
------------------

A testbench may watch the following internal signals of ``bfy_noc_top``,
and no others. The top must provide them under exactly these names, with
``n`` the node (0 to 11) and ``p`` the router port.

.. list-table::
   :header-rows: 1

   * - Name
     - Type
     - Meaning
   * - ``bfy_noc_top.g_node[n].u_router.router_link_flit[p]``
     - ``bfy_noc_flit_t``
     - Output register of port ``p`` of router ``n``
   * - ``bfy_noc_top.g_node[n].u_router.link_router_flit[p]``
     - ``bfy_noc_flit_t``
     - Input ``p`` of router ``n``, the NI's flit on ``PORT_LOCAL``
   * - ``bfy_noc_top.g_node[n].inj_slot``
     - ``logic [4:0]``
     - Slot counter of the NI of node ``n``

A link checker can compare every output register with the cycle this
specification predicts for each flit, and assert that all slot counters are
equal in every cycle.
