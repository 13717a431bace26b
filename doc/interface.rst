Butterfly-DMC interface specification
=====================================

Butterfly-DMC drives one 64-bit DDR4 rank of x8 devices (16 banks in 4 bank
groups, 8 Gb each) through a DFI 1:4 interface and serves eight AXI4
requestors. Every requestor owns a private set of banks and keeps its rows
open. Every access gets a latency bound that software programs per requestor
and class, and the controller checks each access against it.

This document specifies what is seen at the ports and registers. You can
verify the block from it without reading the RTL. The approach follows
"Worst Case Analysis of DRAM Latency in Multi-Requestor Systems" (Wu, Krish,
Pellizzoni), sections on the memory controller model and the worst-case
analysis.

Time and numbering
------------------

``clk`` runs at 366.7 MHz, one quarter of the 1466.7 MHz DRAM clock. A
*cycle* is one ``clk`` period. Cycles are numbered from an arbitrary origin.
Each cycle carries four DRAM clocks, DFI phases 0 to 3, and DRAM clock
``4c + p`` is phase ``p`` of cycle ``c``. All timing parameters are in DRAM
clocks (nCK) unless their name ends in ``_cyc``.

A command *is on DFI at clock N* when its phase of the DFI command signals
carries it in cycle ``N div 4``. Every rule below that names a clock means a
DFI clock in this sense. A cycle ``c`` is *the cycle of* an AXI or APB
event when the handshake completes at the rising edge that ends cycle ``c``.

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

AXI4 requestor ports
~~~~~~~~~~~~~~~~~~~~

There are eight AXI4 slave ports, ``axi0_*`` to ``axi7_*``. Port ``r`` is
requestor ``r``. Every port has the full AXI4 signal set below with the
prefix ``axiR_``. ``AXI_ID_W`` is a parameter of ``bfy_dmc_top`` (6 by
default).

.. list-table::
   :header-rows: 1

   * - Channel
     - Signals (width)
   * - AW
     - ``awid`` (``AXI_ID_W``), ``awaddr`` (33), ``awlen`` (8), ``awsize`` (3),
       ``awburst`` (2), ``awlock``, ``awcache`` (4), ``awprot`` (3),
       ``awqos`` (4), ``awvalid``, ``awready``
   * - W
     - ``wdata`` (128), ``wstrb`` (16), ``wlast``, ``wvalid``, ``wready``
   * - B
     - ``bid`` (``AXI_ID_W``), ``bresp`` (2), ``bvalid``, ``bready``
   * - AR
     - ``arid`` (``AXI_ID_W``), ``araddr`` (33), ``arlen`` (8), ``arsize`` (3),
       ``arburst`` (2), ``arlock``, ``arcache`` (4), ``arprot`` (3),
       ``arqos`` (4), ``arvalid``, ``arready``
   * - R
     - ``rid`` (``AXI_ID_W``), ``rdata`` (128), ``rresp`` (2), ``rlast``,
       ``rvalid``, ``rready``

``awcache``, ``awprot``, ``awqos`` and their AR twins are ignored.

APB4 register port
~~~~~~~~~~~~~~~~~~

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

DFI 1:4
~~~~~~~

Every phase signal is a packed array with phase 0 in the low bits. All
outputs are registered.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``dfi_address``
     - out
     - 4 x 18
     - DDR4 A17 to A0, with RAS_n, CAS_n and WE_n on A16, A15 and A14
   * - ``dfi_bank``
     - out
     - 4 x 2
     - Bank address BA1 and BA0
   * - ``dfi_bg``
     - out
     - 4 x 2
     - Bank group BG1 and BG0
   * - ``dfi_act_n``
     - out
     - 4 x 1
     - ACT_n
   * - ``dfi_cs_n``
     - out
     - 4 x 1
     - Chip select, low on a phase that carries a command
   * - ``dfi_cke``
     - out
     - 4 x 1
     - Clock enable, alike on all four phases
   * - ``dfi_odt``
     - out
     - 4 x 1
     - Always low; termination is set through MR1, MR2 and MR5
   * - ``dfi_reset_n``
     - out
     - 4 x 1
     - DRAM reset, active low, alike on all four phases
   * - ``dfi_wrdata_en``
     - out
     - 4 x 1
     - Write data enable
   * - ``dfi_wrdata``
     - out
     - 4 x 128
     - Write data, two DDR beats per phase, first beat in the low half
   * - ``dfi_wrdata_mask``
     - out
     - 4 x 16
     - Write data mask, 1 masks the byte
   * - ``dfi_rddata_en``
     - out
     - 4 x 1
     - Read data enable
   * - ``dfi_rddata``
     - in
     - 4 x 128
     - Read data
   * - ``dfi_rddata_valid``
     - in
     - 4 x 1
     - Read data valid
   * - ``dfi_init_start``
     - out
     - 1
     - PHY initialization request
   * - ``dfi_init_complete``
     - in
     - 1
     - PHY ready
   * - ``dfi_train_start``
     - out
     - 1
     - Training request, after the DRAM has been initialized
   * - ``dfi_train_done``
     - in
     - 1
     - Training finished

Command encoding
~~~~~~~~~~~~~~~~

A phase carries a command when its ``dfi_cs_n`` is low. Address, bank and
bank group of a phase without a command are don't care.

.. list-table::
   :header-rows: 1

   * - Command
     - ``act_n``
     - A16 A15 A14
     - Other fields
   * - ACT
     - 0
     - row
     - A15 to A0 row, A17 0, BG and BA of the bank
   * - RD
     - 1
     - 1 0 1
     - A9 to A0 column (A2 to A0 zero), A10 0, A12 1, BG and BA
   * - WR
     - 1
     - 1 0 0
     - as RD
   * - PRE
     - 1
     - 0 1 0
     - A10 0, BG and BA
   * - PREA
     - 1
     - 0 1 0
     - A10 1
   * - REF
     - 1
     - 0 0 1
     -
   * - MRS
     - 1
     - 0 0 0
     - A13 to A0 value, BG0 and BA1:BA0 the register number, BG1 0
   * - ZQCL
     - 1
     - 1 1 0
     - A10 1

Address bits not listed are zero. Bank index ``b`` is ``{BG, BA}``, so bank
``b`` is in bank group ``b div 4``.

Address mapping
---------------

Each requestor sees its own address space, starting at zero. The partition
register of requestor ``r`` is a 16-bit mask of the banks it owns. With ``k``
banks owned (``k`` is 0, 1, 2, 4, 8 or 16), the space holds ``k`` x 512 MB
and a port address splits as follows.

.. list-table::
   :header-rows: 1

   * - Bits
     - Meaning
   * - 5:0
     - Byte in the 64-byte line
   * - 12:6
     - Column burst, DRAM column A9 to A3
   * - 12 + log2(k) : 13
     - Index ``i`` of the owned bank; the bank is the ``i``-th set bit of the mask, counting from bank 0
   * - 28 + log2(k) : 13 + log2(k)
     - Row
   * - 32 : 29 + log2(k)
     - Must be zero

A line whose address has a nonzero bit above the row, or of a requestor
with no banks, is *out of range*.

At reset, requestor ``r`` owns the two banks of bank group ``r mod 4`` with
bank address ``2 (r div 4)`` and ``2 (r div 4) + 1``. Requestors adjacent in
index therefore sit in different bank groups.

AXI behaviour
-------------

Bursts and lines
~~~~~~~~~~~~~~~~

A burst covers the 64-byte lines that its beats touch. Each line is one
*access*, one BL8 column access in DRAM. INCR bursts up to 256 beats and WRAP
bursts of 2, 4, 8 and 16 beats are supported, with any ``awsize`` up to 16
bytes (narrow transfers) and unaligned start addresses. The lines of a
burst are taken in the order their first beat reaches them. A write line is
written under the union of its beats' strobes, and its other bytes are
masked on DFI, whatever an earlier write left in the same buffer line. An
INCR burst must not cross a 4 KB boundary, as AXI requires.

A FIXED burst, a burst with a reserved burst type, an ``awsize`` or
``arsize`` above 16 bytes, or a WRAP burst whose length is not 2, 4, 8 or 16
is answered with SLVERR (read data zero), makes no DRAM access, and has its W
beats consumed. WLAST is not used: the burst length decides where a write
burst ends. An INCR burst that crosses a 4 KB boundary, which AXI forbids,
wraps its beat addresses inside the 4 KB page. If its wrapped beats come
back to the line of its first beat, the burst is answered like a FIXED
burst (SLVERR, no DRAM access, W beats consumed). This happens exactly when
the burst has beats of 16 bytes and its length in beats plus bits 5:4 of its
start address is at least 257 (256 beats with bit 4 or 5 set, 255 beats with
bit 5 set, or 254 beats with both set). An exclusive access is performed as a normal access and answered
OKAY. A port returns R beats in AR order and B responses in AW
order, whatever the IDs. ``rid`` and ``bid`` echo the request's ID.

Acceptance
~~~~~~~~~~

A port keeps up to 8 read and 8 write bursts outstanding. A burst counts
as outstanding from the cycle after its AR or AW handshake through the
cycle of the handshake of its last R beat or of its B. Every port has its
own read-return buffer of 8 lines and write buffer of 8 lines.

The port accepts a W beat from the cycle after the AW handshake of its
burst, not in that cycle, and only into a free line of its write buffer. A
write-buffer line is taken by the first W beat that touches it. It stays
taken after its WR is on DFI, because the line is read from the buffer just
before its data clocks, and it is free again in the cycle after its write
access completes (see Write data). The port may then reuse it for a new
line. Lines are taken and freed in order.

While all 8 lines are taken, including lines whose WR is on DFI and whose
data clocks have not come, WREADY is low for a beat that needs a new line.
W beats of a burst that makes no DRAM access store nothing and take no
line, but they wait while all 8 lines are taken. AWREADY does not depend on
the write buffer: it is high while fewer than 8 write bursts are outstanding
and the port is open and not draining. ARREADY is high while fewer than 8
read bursts are outstanding and the port is open and either not draining or
under the exception given in Drain. Read-return lines are reserved lowest
free index first.

All ready outputs are low while ``rst_n`` is asserted and until
``STATUS.INIT_DONE`` is set, and while ``STATUS.RESEQ_BUSY`` is set. During
a drain (below) AWREADY is low, and ARREADY is low except as the drain rule
allows. WREADY stays available during a drain, so that accepted writes can
finish.

Port stream
~~~~~~~~~~~

The accesses of one port form one in-order stream. At most one access enters
the stream per cycle.

* A read line is ready to enter in cycle ``t + 1 + i`` at the earliest, where
  ``t`` is the cycle of its AR handshake and ``i`` its index in the burst, and
  only once it can reserve a line of the read-return buffer. A buffer line is
  freed in the cycle after the handshake of its last R beat.
* A write line is ready to enter in the cycle after the W handshake that
  completes its data (the beat that writes its last byte lane in the burst,
  or the WLAST beat).
* When a read line and a write line are both ready, the write line enters.
  Otherwise the oldest ready line of the waiting kind enters. Lines of one
  kind enter in burst order.
* A burst that makes no DRAM access enters no stream. The port splits its
  read bursts into lines in AR order, and a read burst of this kind still
  takes one cycle of that split. That cycle is the first after both its AR
  handshake and the entry of the previous read line (or the previous such
  cycle), and the next read line is ready no earlier than the cycle after
  it. The burst is answered in its turn among the responses. Out of
  range is judged per burst from its start address, which gives the
  per-line answer for every burst that keeps the 4 KB rule. DECERR takes
  precedence over SLVERR.

A line that enters the stream in cycle ``s`` enters its command generator in
cycle ``s + 2`` (the address-mapper stage) when the generator has room. The
command generator holds its current access and up to two waiting accesses,
and the stream and mapper stages hold one more line each, so a port holds at
most five accesses between its stream and the DRAM. An access leaves this
window two cycles after its RD or WR is on DFI. A line enters the stream only
while fewer than five of the port's accesses are in the window.

Same-address outcome
~~~~~~~~~~~~~~~~~~~~

Banks are private, so two ports never reach one DRAM location. Within a
port, accesses reach DRAM in stream order. A read returns the data of every
write line that entered the stream before it and of no write line that
entered after it. In particular, a read whose AR is accepted after a write's
AW can overtake that write while the write's data is incomplete, and then
returns the old data. AXI leaves this order to the slave until the B
response has been sent, and a master that needs the new data waits for B.

Responses
~~~~~~~~~

A read line's first R beat is valid 4 cycles after the line completes (see
Read data), or in the cycle after the handshake of the previous R beat if
that is later, and the beats of consecutive lines follow one per cycle. The
B response of a write burst is valid in the cycle after the last of its
lines has completed (data sent on DFI), or in the cycle after the previous
B handshake if that is later. A burst that makes no DRAM access gets its B
response 2 cycles after its last W beat, or its first R beat 2 cycles after
its AR, at the earliest. The B response of a write burst is the worst of
its lines, DECERR over SLVERR over OKAY, and every R beat carries the
response of its own line.

.. list-table::
   :header-rows: 1

   * - Case
     - Response
   * - FIXED burst
     - SLVERR on every R beat or on B, no DRAM access, W beats consumed
   * - Out-of-range line
     - DECERR for that line's beats (read data zero), no DRAM access
   * - Read line without data at its expected clock (below)
     - SLVERR for that line's beats, read data zero
   * - Exclusive access
     - Normal access, OKAY

Command generation
------------------

Every requestor has a command generator that takes its accesses one at a
time, in stream order, under the open-row policy.

* A row hit (the bank holds the access's row) needs RD or WR.
* A bank holding another row needs PRE, ACT, then RD or WR.
* An idle bank needs ACT, then RD or WR.

The generator moves to its next access in the cycle its current access's RD
or WR is on DFI. A requestor has at most one command in the global FIFO.

The *start* of an access is the later of the cycle it enters its command
generator and the cycle its requestor's previous RD or WR is on DFI. Its
*class* is open when its bank holds its row after every command on DFI
before its start cycle, and closed otherwise. An access that starts while a
refresh is pending (from the due cycle until ``tRFC`` after the REF) is
closed whatever its row state.

FIFO entry
~~~~~~~~~~

A command enters the global FIFO at its *entry clock* and takes its age from
it. The entry clock is the earliest clock ``E`` that meets all of the
following.

* ``E >= 4 (d + 2)``, where ``d`` is the cycle in which the requestor's
  previous command was on DFI, or the start cycle of the access for its first
  command.
* The constraints of its own bank hold at ``E``:

  .. list-table::
     :header-rows: 1

     * - Command
       - Earliest clock, from the last command to the same bank
     * - ACT
       - PRE + ``tRP``, PREA + ``tRP``, ACT + ``tRC``, REF + ``tRFC``
     * - RD, WR
       - ACT + ``tRCD``
     * - PRE
       - ACT + ``tRAS``, RD + ``tRTP``, WR + ``CWL`` + 4 + ``tWR``

* No refresh hold is in force, or the access started before the due cycle
  and the command is its RD or WR (see Refresh). For a command that waited
  for a refresh, ``d`` in the first rule is the cycle of the REF.

Global FIFO arbitration
~~~~~~~~~~~~~~~~~~~~~~~

A command in the FIFO is *legal* at clock ``N`` when ``N`` is at or after its
entry clock and the rank constraints below hold at ``N`` against every
command on DFI before ``N``.

.. list-table::
   :header-rows: 1

   * - Command
     - Rank constraint, ``_L`` within one bank group, ``_S`` across groups
   * - ACT
     - every earlier ACT + ``tRRD_S`` or ``tRRD_L``, fourth-last ACT + ``tFAW``
   * - RD
     - every earlier RD or WR + ``tCCD_S`` or ``tCCD_L``, every earlier WR + ``CWL`` + 4 + ``tWTR_S`` or ``tWTR_L``
   * - WR
     - every earlier RD or WR + ``tCCD_S`` or ``tCCD_L``, every earlier RD + ``tRTW``
   * - PRE
     - none

In every cycle the arbiter forms three candidates: the oldest ACT in the
FIFO, the oldest RD or WR in the FIFO, and the oldest PRE in the FIFO that
is legal at some clock of the cycle. Age is the entry clock, and commands
with equal entry clocks are ordered by requestor index, lowest oldest. A
younger ACT never issues while an older ACT waits, and a younger RD or WR
never issues while an older RD or WR waits. A PRE may issue ahead of any
older command.

The candidates are placed in age order. Each is placed at the earliest
phase of the cycle at which it is legal and which no older candidate took.
A candidate without such a phase waits. At most one ACT, one RD or WR and
one PRE issue per cycle, and at most one command per clock. Because
``tRRD_S`` and ``tCCD_S`` are at least 4, the three command kinds never
constrain each other within one cycle.

While the refresh engine owns the command bus (from a PREA or initialization
step until its wait ends), no FIFO command issues.

Data transfer
-------------

Write data
~~~~~~~~~~

For a WR on DFI at clock ``W``, ``dfi_wrdata_en`` is high at clocks
``W + tphy_wrlat`` to ``W + tphy_wrlat + 3``, and the line is driven on
``dfi_wrdata`` at clocks ``W + tphy_wrlat + tphy_wrdata`` to ``+ 3``, 16
bytes per clock in line order, with ``dfi_wrdata_mask`` high for every byte
that no strobe of the burst wrote. A write access *completes* in the cycle
that holds its last data clock.

The controller times write-to-read, write recovery and every bound from
``CWL``, and it places a RD or PRE after a WR without waiting for the WR's
data on DFI. Software must therefore keep ``tphy_wrlat + tphy_wrdata`` at
or below ``CWL``, in addition to the relation between the DFI write timing
and ``CWL`` that the PHY itself requires. The controller does not check
either relation.

Read data
~~~~~~~~~

For a RD on DFI at clock ``R``, ``dfi_rddata_en`` is high at clocks
``R + trddata_en`` to ``R + trddata_en + 3``. The controller takes
``tphy_rdlat`` as the exact delay the PHY was trained to: the line is
expected with ``dfi_rddata_valid`` high at clocks ``X`` to ``X + 3``, where
``X = R + trddata_en + tphy_rdlat``, 16 bytes per clock in line order. A read
access *completes* in the cycle that holds clock ``X + 3``.

If ``dfi_rddata_valid`` is low at any of those four clocks, the line is
answered with SLVERR and zero data, and ``ERR.RD_MISSING`` is set. Read data
valid at a clock that no outstanding RD expects is dropped and sets
``ERR.RD_STRAY``. The rule is per clock, so a late burst that runs into the
window of the next RD is taken as that RD's data. Read data valid is ignored
while ``STATUS.INIT_DONE`` is clear. On clocks without write data,
``dfi_wrdata`` and ``dfi_wrdata_mask`` are zero.

Smallest supported DFI timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tphy_wrlat`` and ``trddata_en`` must be at least 8. A smaller write ends
with PSLVERR.

Latency and the monitor
-----------------------

The latency of an access is its completion cycle minus its start cycle, in
cycles. Software programs one bound per requestor and class. Every cycle the
monitor compares the age (current cycle minus start cycle) of each
requestor's oldest unfinished read and oldest unfinished write with the
bound of its class. In the first cycle in which the age exceeds the bound,
the monitor counts one violation for the requestor and sets its bit in
``VIOL``, while ``CTRL.MON_EN`` is set. An access that completes with a
latency at or under its bound is never counted.

The bound calculator gives these bounds, in cycles, for the register reset
values, the reset partition included.

.. list-table::
   :header-rows: 1

   * - Requestor
     - Open read
     - Closed read
     - Open write
     - Closed write
   * - 0
     - 50
     - 226
     - 47
     - 224
   * - 1
     - 50
     - 235
     - 47
     - 227
   * - 2
     - 50
     - 244
     - 47
     - 237
   * - 3
     - 50
     - 248
     - 47
     - 245
   * - 4
     - 50
     - 260
     - 47
     - 253
   * - 5
     - 50
     - 264
     - 47
     - 261
   * - 6
     - 50
     - 272
     - 47
     - 265
   * - 7
     - 50
     - 276
     - 47
     - 273

You can print the bounds of another parameter set with
``python3 dv/model/bound_calc.py NAME``, where ``dv/tests/cases/NAME.json``
gives the set's timing, DFI timing, mode register and partition values
(``ddr4_2933_jedec`` differs from the reset values only in power-up waits,
which do not enter the bounds, and gives the table above).

For every completed access, ``MAXLAT`` of its requestor and class is raised
to its latency if larger. A requestor's reads complete in start order and so
do its writes.

The compare also runs in the completion cycle, so a latency of bound + 1 is
counted. An access that becomes its requestor's oldest after its age has
passed the bound is counted in that cycle, however long it has waited. A
``BOUND`` write takes effect at once. When a requestor's oldest read and
oldest write first exceed their bounds in the same cycle, ``VIOL_CNT`` rises
by 2. ``CTRL.MON_EN`` gates only the violation count and ``VIOL``, and an
access whose first excess falls while it is clear is never counted.
``VIOL`` and ``VIOL_CNT`` change 2 cycles after the first excess,
``MAXLAT`` 2 cycles after the completion and ``REF_MAX`` 1 cycle after the
REF. ``MON_CLEAR`` takes effect at the end of its cycle, and an update in
the same cycle is kept.

A black-box testbench computes each latency from the port events and DFI as
follows. An access's entry cycle is two cycles after its stream entry (see
Port stream), its start follows from the RD and WR on DFI, and its
completion is on DFI.

Refresh and initialization
--------------------------

Initialization
~~~~~~~~~~~~~~

After a core reset ``dfi_reset_n`` is low, ``dfi_cke`` is low and
``dfi_cs_n`` is high on every phase. Initialization starts when software
writes 1 to ``CTRL.INIT_START``. It marks every bank idle and runs these
steps. Every command is placed at phase 0, at the first phase-0 clock that
meets its wait.

#. ``dfi_init_start`` rises and stays high until ``dfi_init_complete`` is
   seen high. This handshake only says that the PHY is ready. Let ``I`` be
   the cycle in which ``dfi_init_complete`` is first seen.
#. ``dfi_reset_n`` stays low for ``T_RESET_CYC`` more cycles and rises in
   cycle ``I + 1 + T_RESET_CYC``.
#. ``dfi_cke`` rises ``T_CKE_CYC`` cycles after ``dfi_reset_n``.
#. MRS to MR3, MR6, MR5, MR4, MR2, MR1 and MR0, the first ``tXPR`` after the
   CKE rise and each later one ``tMRD`` after the previous.
#. ZQCL ``tMOD`` after the last MRS.
#. The engine waits until ``tZQinit`` after the ZQCL and ``tDLLK`` after the
   MRS to MR0.
#. If ``CTRL.TRAIN_EN`` is set, ``dfi_train_start`` rises in the cycle in
   which the waits of the previous step end and stays high until
   ``dfi_train_done`` is seen high. The PHY may drive the DRAM during
   training, and the MR6 value it trains is kept (the controller writes MR6
   again only at the next initialization).
#. ``STATUS.INIT_DONE`` is set, the ports open and the refresh schedule
   starts in cycle ``T0``: the cycle after ``dfi_train_done`` is first seen
   high, or without training the cycle in which the waits of step 6 end.

``CTRL.INIT_START`` is accepted only while ``STATUS.INIT_DONE`` and
``STATUS.INIT_BUSY`` are both clear (before the first initialization) or
while ``STATUS.DRAINED`` is set. Otherwise the write ends with PSLVERR and
starts nothing. A second initialization first clears ``STATUS.INIT_DONE``
and closes the ports. It drives ``dfi_reset_n`` and ``dfi_cke`` low from the
cycle in which ``dfi_init_start`` rises, so the DRAM content is lost. It then
runs every step.

Every wait ends in the first cycle ``e`` with ``4 e >= 4 d + W`` and
``e >= d + 1``, where ``d`` is the cycle of the event it is counted from and
``W`` the wait in clocks (``T_RESET_CYC`` and ``T_CKE_CYC`` count cycles, and
a value of 0 acts as 1). ``dfi_init_start`` is high from two cycles after
the core cycle of the ``INIT_START`` write until ``I``. Step 7 uses the value
that ``CTRL.TRAIN_EN`` holds in the cycle before the waits of step 6 end.

Refresh
~~~~~~~

Refresh ``k`` (``k`` = 1, 2, ...) falls due in the first cycle ``c`` with
``4 c >= 4 T0 + k tREFI``. The schedule is fixed, so a late refresh does not
move the next one.

From the due cycle on, the refresh is pending and the engine drains.

* A PRE or ACT in the FIFO is withdrawn and enters again after the refresh.
* The RD or WR of an access that started before the due cycle still enters
  and issues. Nothing else enters the FIFO.
* PREA is on DFI at phase 0 of the first cycle
  ``c >= max(D + 2, L + 2, F + 3)`` at which ``tRAS``, ``tRTP`` and write
  recovery allow a PRE to every bank. ``D`` is the due cycle and ``L`` the
  cycle of the last such RD or WR. ``F`` is the end cycle of the last
  reconfiguration that started in cycle ``D - 2`` or earlier (see
  Reconfiguration). A term whose event did not happen is left out.
* REF is on DFI at the first phase-0 clock at or after PREA + ``tRP``. No
  command is on DFI in between. The *hold* (only pre-due RD and WR enter)
  runs from the due cycle until the REF is on DFI.
* The first ACT after the refresh is legal at REF + ``tRFC``. The refresh
  stays pending, for the class rule, until its pending end ``U``, the first
  cycle with ``4 U >= REF + tRFC``.
* After the refresh every bank is idle, and every generator chooses its
  command again from the idle state.

A refresh that falls due while another is pending is served after it, with
its own delay. Its PREA also waits until ``tRFC`` after the previous REF.
This never happens while ``tREFI`` / 4 cycles is longer than a whole
refresh, which every bound assumes. Refreshes are served in due order, and
at most two wait for their REF, also while a third is in its ``tRFC`` wait.
A refresh that falls due while two wait is a configuration error. It is
dropped and never placed, and the refreshes after it keep their due cycles.
A REF on DFI in the due cycle of another refresh counts first, so the
refresh that it serves no longer waits in that cycle.

The due-to-REF delay of a REF is its cycle minus the due cycle of the
refresh it serves under these rules. ``REF_MAX`` keeps the largest delay,
and a delay over ``REF_LIMIT`` sets ``ERR.REF_LATE``.

The latency analysis lets each access meet at most one refresh, so a bound
must not exceed ``tREFI`` div 4 - ``P`` cycles. Here ``P`` is the longest
time from a due cycle to the end of that refresh's pending time, made up of
the drain (one RD or WR per other requestor), PREA, ``tRP`` and ``tRFC``.
Refreshes fall due at least ``tREFI`` div 4 cycles apart, and a refresh
delays only accesses that start before its pending time ends, so an access
that finishes within such a bound is done before the next refresh falls due.
At the reset values ``P`` is 180 cycles and the largest supported bound is
2,680 cycles (checked by ``make test``). The bound calculator refuses a
parameter set that would need a larger bound, and one with ``tRFC`` below 8
clocks, because the first ACT after a refresh cannot enter the FIFO before
8 clocks after the REF's cycle begins. You can still program a larger
``BOUND`` value, but the analysis does not cover it.

A refresh that falls due in cycle ``S + 2`` or later of a reconfiguration
waits for the reconfiguration's end ``F`` (see Reconfiguration), so it can
stay pending longer than ``P``. No access is in flight from ``S`` to ``F``,
so such a refresh delays an access no more than one that falls due in the
access's start cycle, but it leaves less time before the next refresh. The
largest supported bound is therefore ``tREFI`` div 4 minus the larger of
``P`` and ``P_R``. ``P_R`` is the time from ``D = S + 2`` to the pending end
of that refresh when its PREA is in ``F + 3`` and the reconfiguration replays
all seven mode registers after a PREA that waits for ``tRAS``, ``tRTP`` and
write recovery of a command in cycle ``S - 1``. ``P_R`` exceeds ``P`` only
where the drain part of ``P`` is short, for example when two requestors own
banks.

Reconfiguration
~~~~~~~~~~~~~~~

A reconfiguration is armed by an accepted write to a mode register, ``CL``,
``CWL`` or a ``PART`` register while ``CTRL.DRAIN_REQ`` is set, and it starts
when a ``CTRL`` write clears ``DRAIN_REQ`` while ``STATUS.INIT_DONE`` is set.
An accepted ``INIT_START`` disarms it, because initialization writes every
mode register. Refresh goes on during a drain on its schedule.

``STATUS.RESEQ_BUSY`` is set in the start cycle ``S`` of the
reconfiguration and clears in its end cycle ``F``. The engine places PREA at
phase 0 of the first cycle ``c >= max(S, U) + 3`` at which every bank allows
a PRE, where ``U`` is the pending end of the last refresh placed before it
(``c >= S + 3`` when there is none). After a mode register, ``CL`` or
``CWL`` write it then places MRS to MR3, MR6, MR5, MR4, MR2, MR1 and MR0,
the first ``tRP`` after PREA and each later one ``tMRD`` after the previous,
with MR0's DLL reset bit (A8) cleared, and without MR6 while
``CTRL.TRAIN_EN`` is set. ``F`` is the cycle in which the wait of ``tMOD``
after the last MRS ends, or the wait of ``tRP`` after PREA when no MRS is
needed. The ports then open.

A refresh and a reconfiguration are served one after the other. A refresh
with due cycle ``D <= S + 1`` is served first, which includes a refresh that
is pending in cycle ``S`` and one that falls due in cycle ``S`` or
``S + 1``. The reconfiguration's PREA then waits for its pending end ``U``.
A refresh with ``D >= S + 2`` waits until the reconfiguration has ended,
through the ``F + 3`` term of its PREA (see Refresh). A reconfiguration that
starts right after another has ended follows the same rules.

No port shows ``S``. It lies after the first ``clk`` cycle in which
``apb_psel`` is high for the ``CTRL`` write and no later than the cycle in
which that write completes. When the write completes by cycle ``U``, the
PREA is therefore at phase 0 of cycle ``U + 3``, because every bank is idle
after a refresh.

Drain
-----

While ``CTRL.DRAIN_REQ`` is set, AWREADY is low on every port. ARREADY stays
low too, except on a port that holds an accepted write burst whose W data
is still incomplete, where AR is accepted as usual, because its master may
need read data to finish the write. ``STATUS.DRAINED`` is set once
``CTRL.DRAIN_REQ`` is set and every accepted access has finished its DRAM
access (write data sent, read data in the return buffer), every accepted
write burst has all its W beats, no refresh is pending, and neither a
reconfiguration nor an initialization runs. R beats and B responses may still be
waiting for their masters.

Resets
------

.. list-table::
   :header-rows: 1

   * - Event
     - Effect
   * - ``rst_n`` asserted
     - Every core register returns to its reset value, the configuration
       included. DFI outputs take their reset state (``dfi_reset_n`` low,
       ``dfi_cke`` low, ``dfi_cs_n`` high, no data enables). Every AXI
       ready and valid output is low. Accesses in flight are lost.
   * - ``rst_n`` released
     - The ports stay closed until software initializes the DRAM again.
       An AXI request presented in the first cycle after the release waits
       with its ready low.
   * - APB transfer while the core is in reset
     - Completes with PSLVERR, reads zero, writes nothing. This also holds
       after ``rst_n`` is released, until the release has reached the APB
       side (three ``clk`` cycles and about two ``pclk`` cycles). A transfer in flight when the core
       reset is asserted ends with PSLVERR, or normally if the core had
       already answered it.
   * - ``presetn`` asserted
     - The APB transfer in progress is abandoned. A write whose crossing had
       started into the core completes there exactly once; one that had
       not started is not performed. Traffic runs on.
   * - ``presetn`` released
     - ``apb_pready`` is held low for the first two ``pclk`` cycles, so a
       transfer started in the first cycle waits, then completes normally.
       A transfer also waits for a write still crossing from before the
       reset.

Registers
---------

Every register is 32 bits wide at a word address. Unused bits read zero and
must be written zero. Access types: RW read-write, RO read-only, W1C write
one to clear, W1P write one to act (reads zero).

An APB transfer ends with PSLVERR, and writes nothing, when it addresses no
register, writes a read-only register, writes with ``apb_pstrb`` other than
``4'hF``, writes a value with a bit set outside its fields, writes a value
below a field's minimum, writes a drain-only register while it may not be
written, or when the core is in reset.

The checks are made in this order, and the first that fails decides: an
unmapped or read-only register, the strobes, bits outside the fields, a
value below a minimum, a drain-only register, ``INIT_START`` legality, then
the ``PART`` rules. A refused ``INIT_START`` refuses the whole ``CTRL``
write.

*Drain-only* registers may be written only while ``STATUS.DRAINED`` is set,
or before the first initialization (``STATUS.INIT_DONE`` and
``STATUS.INIT_BUSY`` both clear).

A transfer reaches the core through the APB crossing and is performed there
in one ``clk`` cycle, its *core cycle*. A write takes effect at the end of
that cycle, and a read returns the register values of that cycle. No port
shows it. It lies after the first ``clk`` cycle in which ``apb_psel`` is
high for the transfer and no later than the cycle of the transfer's
completion. Effects that this
specification times from a write, such as the rise of ``dfi_init_start``
and the start of a reconfiguration, count from its core cycle.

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
     - 0x42465901
     - Block identification
   * - 0x004
     - ``CTRL``
     - RW
     - 0x00000014
     - 0 ``INIT_START`` (W1P), 1 ``DRAIN_REQ``, 2 ``MON_EN``, 3 ``MON_CLEAR``
       (W1P, reads 0, clears ``MAXLAT``, ``VIOL_CNT`` and ``REF_MAX``),
       4 ``TRAIN_EN``
   * - 0x008
     - ``STATUS``
     - RO
     - 0x00000000
     - 0 ``INIT_DONE``, 1 ``INIT_BUSY``, 2 ``DRAINED``, 3 ``REF_PENDING``,
       4 ``RESEQ_BUSY``
   * - 0x00C
     - ``ERR``
     - W1C
     - 0x00000000
     - 0 ``RD_MISSING``, 1 ``RD_STRAY``, 2 ``PART``, 3 ``REF_LATE``, sticky
   * - 0x010
     - ``ERR_IRQ_EN``
     - RW
     - 0x0000000F
     - 3:0 interrupt enable per ``ERR`` bit
   * - 0x014
     - ``VIOL``
     - W1C
     - 0x00000000
     - 7:0 sticky bound violation per requestor
   * - 0x018
     - ``VIOL_IRQ_EN``
     - RW
     - 0x000000FF
     - 7:0 interrupt enable per ``VIOL`` bit
   * - 0x01C
     - ``IRQ_STATUS``
     - RO
     - 0x00000000
     - 0 ``irq`` as driven
   * - 0x020
     - ``REF_MAX``
     - RO
     - 0x00000000
     - 15:0 largest due-to-REF delay, cycles, saturating
   * - 0x024
     - ``REF_LIMIT``
     - RW
     - 0x0000FFFF
     - 15:0 due-to-REF delay limit, cycles
   * - 0x040 + 4 i
     - ``TIMING[i]``
     - RW, drain-only
     - see below
     - one timing parameter each
   * - 0x0C0
     - ``TPHY_WRLAT``
     - RW, drain-only
     - 14
     - 5:0, at least 8
   * - 0x0C4
     - ``TPHY_WRDATA``
     - RW, drain-only
     - 2
     - 3:0
   * - 0x0C8
     - ``TRDDATA_EN``
     - RW, drain-only
     - 19
     - 5:0, at least 8
   * - 0x0CC
     - ``TPHY_RDLAT``
     - RW, drain-only
     - 8
     - 5:0
   * - 0x0E0 + 4 m
     - ``MR[m]``, m = 0 to 6
     - RW, drain-only
     - see below
     - 13:0 value of mode register m
   * - 0x100 + 4 r
     - ``PART[r]``
     - RW, drain-only
     - see Address mapping
     - 15:0 bank mask of requestor r
   * - 0x200 + 16 r + 4 k
     - ``BOUND[r][k]``
     - RW
     - 0x0000FFFF
     - 15:0 bound of requestor r, class k, cycles
   * - 0x300 + 16 r + 4 k
     - ``MAXLAT[r][k]``
     - RO
     - 0x00000000
     - 15:0 largest completed latency, saturating
   * - 0x380 + 4 r
     - ``VIOL_CNT[r]``
     - RO
     - 0x00000000
     - 15:0 violation count of requestor r, saturating

Class ``k`` is 0 open read, 1 closed read, 2 open write, 3 closed write.

A ``PART[r]`` write with a bank count other than 0, 1, 2, 4, 8 or 16, or with
a bank that another requestor owns, ends with PSLVERR, writes nothing and
sets ``ERR.PART``.

Timing registers
~~~~~~~~~~~~~~~~

Reset values are DDR4-2933 with 8 Gb x8 devices, from the DDR4 SDRAM
standard (JESD79-4), speed bin and refresh tables.

.. list-table::
   :header-rows: 1

   * - i
     - Name
     - Bits
     - Reset
     - Note
   * - 0
     - ``CL``
     - 8
     - 21
     -
   * - 1
     - ``CWL``
     - 8
     - 16
     -
   * - 2
     - ``tRCD``
     - 8
     - 21
     -
   * - 3
     - ``tRP``
     - 8
     - 21
     -
   * - 4
     - ``tRAS``
     - 8
     - 47
     -
   * - 5
     - ``tRC``
     - 8
     - 68
     -
   * - 6
     - ``tRRD_S``
     - 8
     - 4
     - at least 4
   * - 7
     - ``tRRD_L``
     - 8
     - 8
     -
   * - 8
     - ``tFAW``
     - 8
     - 31
     -
   * - 9
     - ``tCCD_S``
     - 8
     - 4
     - at least 4
   * - 10
     - ``tCCD_L``
     - 8
     - 8
     -
   * - 11
     - ``tWTR_S``
     - 8
     - 4
     - from the end of the write burst
   * - 12
     - ``tWTR_L``
     - 8
     - 11
     - from the end of the write burst
   * - 13
     - ``tWR``
     - 8
     - 22
     - from the end of the write burst
   * - 14
     - ``tRTP``
     - 8
     - 11
     -
   * - 15
     - ``tRTW``
     - 8
     - 11
     - RD to WR, ``CL`` + 4 + 2 - ``CWL``
   * - 16
     - ``tMRD``
     - 8
     - 8
     -
   * - 17
     - ``tMOD``
     - 8
     - 24
     -
   * - 18
     - ``tRFC``
     - 11
     - 514
     -
   * - 19
     - ``tREFI``
     - 16
     - 11440
     -
   * - 20
     - ``tXPR``
     - 11
     - 528
     -
   * - 21
     - ``tZQinit``
     - 11
     - 1024
     -
   * - 22
     - ``tDLLK``
     - 11
     - 1024
     -
   * - 23
     - ``T_RESET_CYC``
     - 20
     - 73340
     - cycles, 200 us
   * - 24
     - ``T_CKE_CYC``
     - 20
     - 183350
     - cycles, 500 us

Software must keep the relations of JESD79-4 between the values
(``tCCD_L`` at least ``tCCD_S``, ``tRRD_L`` at least ``tRRD_S``, ``tWTR_L``
at least ``tWTR_S``). The controller checks only the minimums in the table.
With ``tCCD_L`` below 4, for example, two reads of one bank group are placed
with overlapping data bursts.

Mode register reset values: MR0 0x0F74 (BL8, CL 21, DLL reset, WR 22), MR1
0x0001, MR2 0x0028 (CWL 16), MR3 0x0000, MR4 0x0000, MR5 0x0400 (data mask
on), MR6 0x1000 (tCCD_L 8). Software keeps ``CL`` and ``CWL`` consistent with
MR0 and MR2.

Interrupt
~~~~~~~~~

``irq`` is high while any ``ERR`` bit with its ``ERR_IRQ_EN`` bit set, or any
``VIOL`` bit with its ``VIOL_IRQ_EN`` bit set, is high. It is registered, so
it follows these bits 1 cycle late. ``irq`` is high in cycle ``c + 1``
exactly when a read in cycle ``c`` would find such a bit and its enable set.
``IRQ_STATUS`` reads ``irq`` as driven.

The table gives the cycles for a bit whose enable bit is set. ``W`` is the
core cycle of a write (see Registers).

.. list-table::
   :header-rows: 1

   * - Event
     - Register bit
     - ``irq``
   * - First excess of an access in cycle ``E``
     - ``VIOL`` bit set from ``E + 2``
     - high from ``E + 3``
   * - REF on DFI in cycle ``R`` with a due-to-REF delay over
       ``REF_LIMIT``
     - ``ERR.REF_LATE`` set from ``R + 2``
     - high from ``R + 3``
   * - W1C write of ``ERR`` or ``VIOL`` in cycle ``W`` that clears the last
       set bit with its enable set
     - bit clear from ``W + 1``
     - low from ``W + 2``
   * - ``ERR_IRQ_EN`` or ``VIOL_IRQ_EN`` write in cycle ``W``
     - enable changed from ``W + 1``
     - changed from ``W + 2``

A bit that an event sets from ``W + 1`` stays set after a W1C write in cycle
``W``, because a set wins over a clear.
