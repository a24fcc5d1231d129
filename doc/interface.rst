..
   ============================================================================
   interface.rst : ports, registers and behaviour of mln_dcls_top
   ============================================================================

=====================================
Melun-DCLS Interface Specification
=====================================

1  Overview
===========

Melun-DCLS (top module ``mln_dcls_top``) is the safety subsystem around four
lockstep pairs of RV64 cores. Each pair has a main core and a shadow core. The
main core drives the subsystem, and the shadow core runs the same program two
cycles later. The outputs of the shadow core only feed the comparator.

Each pair has an instruction cache, a lockstep comparator, a commit queue, a
verified store buffer and a pair controller. The rollback build adds a golden
register file with rollback, and the scrubber build adds a background
scrubber. The four pairs share one fill arbiter with token buckets, one AXI4
master, one fault collection unit and one APB4 register block.

The cores are outside the block. They are connected through the core port set
of section 3, which the cores must keep.

1.1  Block diagram
------------------

The diagram shows one of the four pairs and the shared units.

::

      main core p                      shadow core p
        |      ^                         |      ^
        |      |  core inputs            |      |  main core inputs,
        |      |                         |      |  two cycles later
   +----v------+-------------------------v------+--------------------+
   | pair p (x4)                                                     |
   |   lockstep comparator --> commit queue -------------------------+--> dcls_trace_o[p]
   |   instruction cache       verified store buffer, replay slot    |
   |   pair controller         golden file (1), scrubber (2)         |
   +--------+-------------------------+--------------------+---------+
            | fills, device loads     | verified stores    | events
   +--------v-------------------------v----+     +---------v--------------+
   | fill arbiter, token buckets           |     | fault collection unit  |<--> APB4
   | AXI4 master, write arbiter            |     | and registers          |---> irq_error_o
   +-------------------+-------------------+     +------------------------+---> irq_fatal_o
                       |
                       v  AXI4 to L2 (128-bit data, 40-bit address)

   (1) rollback build only   (2) scrubber build only

1.2  Builds
-----------

Two parameters of ``mln_dcls_top``, ``ROLLBACK_EN`` and ``SCRUBBER_EN``,
select the rollback and scrubber parts. Both are 1 by default. Tag parity and
ECC are always present. The table below lists the builds.

==================  ===========  ===========
Build               ROLLBACK_EN  SCRUBBER_EN
==================  ===========  ===========
Base build          0            0
Rollback build      1            0
Scrubber build      0            1
Full build          1            1
==================  ===========  ===========

The BUILD register reports the build (section 11). Text marked *(rollback
build)* or *(scrubber build)* describes a part that the base build does not
contain. In the base build the restore port and ``irq_defer`` of each core are
held at zero, the states RESTORE and HELD are not reachable, and the retry
count and golden-unusable status read zero.

1.3  Clock and reset
--------------------

The block has one clock, ``clk_i``, at 575 MHz (period 1.739 ns). All units
and the APB4 slave run on it, and there is no clock-domain crossing.

``rst_ni`` is the only reset input. It is asynchronous and active low. Its
assertion takes effect at once. Its deassertion is synchronized, and the
block leaves reset on the second rising edge of ``clk_i`` after ``rst_ni``
rises. The AXI4 L2 must be reset together with the block. Each pair also has a
pair reset, which is a synchronous clear of that pair alone (section 12).

2  Ports
========

All port types are declared in the package ``mln_pkg``. Directions are seen
from the block.

2.1  Clock, reset and interrupts
--------------------------------

The table below lists the clock, reset, boot address and interrupt ports.

==================  =====  =====  ==============================================
Port                Dir    Width  Description
==================  =====  =====  ==============================================
``clk_i``           in     1      clock, 575 MHz
``rst_ni``          in     1      block reset, asynchronous, active low
``boot_addr_i``     in     4x64   reset vector of pair p's cores in element p,
                                  stable while the pair is in RESET
``irq_error_o``     out    4      bit p is high while pair p has a record queued
``irq_fatal_o``     out    4      bit p is high while pair p is FENCED or HELD
                                  or its golden state is unusable
==================  =====  =====  ==============================================

Both interrupts are level signals driven from flops. Their timing is given
in section 10.3.

2.2  Core port sets
-------------------

There are eight core port sets, indexed ``[pair][role]`` with role 0 for the
main core and 1 for the shadow core. The table below lists the two ports.

===================  =====  ==================================  ===============================
Port                 Dir    Type                                Description
===================  =====  ==================================  ===============================
``core_dcls_i``      in     ``mln_core_out_t [4][2]``           everything a core drives
``dcls_core_o``      out    ``mln_core_in_t [4][2]``            everything the block drives
                                                                into a core
===================  =====  ==================================  ===============================

The table below lists the fields of ``mln_core_out_t``. The fetch and data
requests use valid and ready handshakes with the ready signals in
``mln_core_in_t``.

==========================  =====  ============================================================
Field                       Width  Description
==========================  =====  ============================================================
``fetch_req.valid``         1      fetch request valid
``fetch_req.addr``          40     address of an 8-byte instruction word, bits [2:0] zero
``data_req.valid``          1      data request valid
``data_req.load``           1      1 for a device load, 0 for a store
``data_req.size``           2      ``mln_size_e``: 0 = 1 byte, 1 = 2, 2 = 4, 3 = 8 bytes
``data_req.addr``           40     byte address, naturally aligned to the size
``data_req.wdata``          64     store data in the byte lanes selected by ``addr[2:0]``,
                                   every other byte zero, zero for a load
``retire.valid``            1      retire record valid
``retire.last``             1      final record of the instruction
``retire.pc``               64     PC of the instruction
``retire.next_pc``          64     PC of the next instruction, final record only, else zero
``retire.rd_valid``         1      the record writes an integer or floating-point register
``retire.rd_file``          1      ``mln_reg_file_e``: 0 = x, 1 = f
``retire.rd_index``         5      register index (x0 is never written)
``retire.rd_value``         64     value written
``retire.csr_valid``        1      the record writes a CSR held in a slot
``retire.csr_slot``         4      CSR slot (section 3.5)
``retire.csr_value``        64     value written
==========================  =====  ============================================================

The table below lists the fields of ``mln_core_in_t``.

==========================  =====  ============================================================
Field                       Width  Description
==========================  =====  ============================================================
``rst_n``                   1      core reset, active low
``fetch_ready``             1      the fetch request is accepted in this cycle when valid
``fetch_rsp.valid``         1      fetch response valid
``fetch_rsp.error``         1      the fetch failed, data is not defined
``fetch_rsp.data``          64     the 8-byte word at the fetch address
``data_ready``              1      the data request is accepted in this cycle when valid
``load_rsp.valid``          1      device load response valid
``load_rsp.error``          1      the load failed, data is not defined
``load_rsp.data``           64     loaded bytes, right-justified and zero-extended
``restore.valid``           1      restore word valid (only while ``rst_n`` is low)
``restore.last``            1      final word of a restore
``restore.target``          7      restore target (section 3.5)
``restore.value``           64     restored value
``irq_defer``               1      *(rollback build)* the core takes no interrupt while it is
                                   high (section 3.3), 0 in the base build
==========================  =====  ============================================================

2.3  Verified retire outputs
----------------------------

The table below lists the verified retire output of each pair. It has the type
of the retire record (``mln_retire_t``) and carries only committed records
(section 6.1).

==================  =====  ==============================  ==================================
Port                Dir    Type                            Description
==================  =====  ==============================  ==================================
``dcls_trace_o``    out    ``mln_retire_t [4]``            committed records of pair p, in
                                                           program order, no backpressure
==================  =====  ==============================  ==================================

2.4  AXI4 master
----------------

The AXI4 master has 128-bit data, a 40-bit address and a 4-bit ID. The port
has no AxLOCK, AxQOS, AxREGION or user signals. The interconnect ties them to
zero. The table below lists the channels.

======================  =====  ===================  ==============================================
Port                    Dir    Type                 Fields
======================  =====  ===================  ==============================================
``axi_aw_o``            out    ``mln_axi_ax_t``     valid, id[3:0], addr[39:0], len[7:0],
                                                    size[2:0], burst[1:0], cache[3:0], prot[2:0]
``axi_aw_ready_i``      in     1                    AWREADY
``axi_w_o``             out    ``mln_axi_w_t``      valid, data[127:0], strb[15:0], last
``axi_w_ready_i``       in     1                    WREADY
``axi_b_i``             in     ``mln_axi_b_t``      valid, id[3:0], resp[1:0]
``axi_b_ready_o``       out    1                    BREADY
``axi_ar_o``            out    ``mln_axi_ax_t``     valid, id[3:0], addr[39:0], len[7:0],
                                                    size[2:0], burst[1:0], cache[3:0], prot[2:0]
``axi_ar_ready_i``      in     1                    ARREADY
``axi_r_i``             in     ``mln_axi_r_t``      valid, id[3:0], data[127:0], resp[1:0], last
``axi_r_ready_o``       out    1                    RREADY
======================  =====  ===================  ==============================================

2.5  APB4 slave
---------------

The APB4 slave has a 12-bit byte address and 32-bit data. The table below
lists its ports.

======================  =====  =====  ============================================
Port                    Dir    Width  Description
======================  =====  =====  ============================================
``apb_psel_i``          in     1      PSEL
``apb_penable_i``       in     1      PENABLE
``apb_pwrite_i``        in     1      PWRITE
``apb_paddr_i``         in     12     PADDR, byte address, bits [1:0] zero
``apb_pwdata_i``        in     32     PWDATA
``apb_pstrb_i``         in     4      PSTRB, 4'hF on a write, ignored on a read
``apb_pprot_i``         in     3      PPROT, accepted and ignored
``apb_prdata_o``        out    32     PRDATA, zero outside a read access phase
``apb_pready_o``        out    1      PREADY
``apb_pslverr_o``       out    1      PSLVERR
======================  =====  =====  ============================================

3  Core Port Contracts
======================

3.1  Handshakes
---------------

A fetch or data request is accepted in a cycle in which its valid and the
matching ready are both high. Ready outputs do not depend on the same cycle's
valid input, and a core can sample ready before it decides to present a
request. Once valid, a request must stay valid and unchanged until it is
accepted or the core's ``rst_n`` goes low.

Fetch and load responses have no backpressure. Each accepted fetch is
answered once, in request order, and each accepted device load is answered
once. A response that falls due while the core's ``rst_n`` is
low is not delivered, and no response for a request accepted before a core
reset is delivered after it. While ``rst_n`` is low all valid signals toward
the core are low, except ``restore.valid``.

3.2  Lockstep rule
------------------

Each input of the shadow core equals the same input of the main core two
cycles earlier, ``rst_n`` and the restore port included. The block drives the
shadow core's inputs from a two-stage delay line and nothing else. The delay
line is reset to the reset values of section 12.3. The shadow core's fetch and
data requests are not served and are only compared.

3.3  Rules the cores must keep
------------------------------

The cores must keep the following rules. The core models of the testbench
check them, and a bound checker asserts the first one on the main core's port.

1. A store and the final retire record of its instruction are presented in the
   same cycle. While ``data_ready`` is low the core holds the store request and
   keeps ``retire.valid`` low. The final record is valid exactly in the cycle
   in which the store is accepted.
2. A load on the data port is always a device load, with an address inside the
   device region. Other loads are served by the core itself and do not reach
   the block.
3. A device load is presented only after every older instruction has retired,
   possibly in the same cycle as the last of those records. Its retire record
   follows its load response, and the core presents no other data request
   until that response has arrived. A core therefore has at most one device
   load outstanding.
4. An instruction sends one retire record, or up to four when it writes
   several CSRs (a trap). Only its final record has ``last`` set, and only that
   record carries ``next_pc``. A store or device load instruction sends exactly
   one record.
5. Only the CSRs of the slot table in section 3.5 are reported, each with its
   slot number.
6. Stores do not update the instruction cache. A core that writes code must
   not fetch it before a pair reset.
7. *(rollback build)* A core takes no interrupt in a cycle in which
   ``irq_defer`` is high. The block raises it after a rollback while the
   replay slot waits for the replayed device load (section 5.4), so that the
   load is not preceded by a trap at its PC.

3.4  Core reset and restore
---------------------------

When ``rst_n`` goes low the core drops all its state and outstanding requests.
While ``rst_n`` is low it can receive restore words. It keeps them aside and
applies them only when the word with ``restore.last`` arrives. A restore that
is cut off by the end of the reset, or that continues into a hold, is
discarded. When ``rst_n`` rises, the core starts at the restored PC with the
restored registers if a complete restore arrived during this reset. Otherwise
it takes a full reset and starts at its reset vector.

*(rollback build)* The block sends the 81 words of a restore on consecutive
cycles in ascending target order, the word for target 80 with ``restore.last``
set. A core must accept the words in any order. The main core's ``rst_n`` rises
in the cycle after the final word, and the shadow core sees both two cycles
later. Every release of the cores in the rollback build follows a restore,
also after a block or pair reset, when the restored state is the reset state
of section 6.6.

3.5  Restore targets and CSR slots
----------------------------------

The table below gives the restore target encoding.

===========  ==============================================================
Target       Restored word
===========  ==============================================================
0            PC (x0 is not restored, and its target holds the PC)
1 to 31      x1 to x31
32 to 63     f0 to f31
64 to 79     CSR slots 0 to 15
80           retire count (the core's instret)
===========  ==============================================================

The table below lists the CSR held in each slot.

=====  =======  =============     =====  =======  ===============
Slot   Address  CSR               Slot   Address  CSR
=====  =======  =============     =====  =======  ===============
0      0x003    fcsr              8      0x306    mcounteren
1      0x300    mstatus           9      0x320    mcountinhibit
2      0x341    mepc              10     0x30A    menvcfg
3      0x342    mcause            11     0x3A0    pmpcfg0
4      0x343    mtval             12     0x3B0    pmpaddr0
5      0x305    mtvec             13     0x3B1    pmpaddr1
6      0x304    mie               14     0x3B2    pmpaddr2
7      0x340    mscratch          15     0x3B3    pmpaddr3
=====  =======  =============     =====  =======  ===============

4  Instruction Fetch
====================

Each pair has a 32 KiB four-way instruction cache with 128 sets of 64-byte
lines. A 40-bit address splits into tag [39:13], set [12:6], half line [5] and
word [4:3]. Each 64-bit word is stored as a (72,64) SECDED codeword, and each
tag carries an even parity bit. The cache serves the main core's fetch port
only. Stores do not update it.

4.1  Hits
---------

A fetch accepted in cycle t that hits is answered in cycle t+3, with the
memory word and ``error`` low, when no older fetch is still waiting. The cache
accepts one fetch per cycle while fetches hit. ``fetch_ready`` is low in RUN
only in these cases:

* the cache uses its arrays for another access in that cycle (a fill row or
  tag write, the probe of a next-line prefetch, a forced scrubber read, or the
  replay of waiting fetches),
* the fetch pipeline or its replay queue has no room,
* an older fetch waits for a fill or for a free fill slot,
* a mismatch has latched (section 6.1).

4.2  Misses and fills
---------------------

A fetch whose line is absent starts a demand fill, unless the line is already
being filled, in which case the fetch waits for that fill. Each pair has two
fill slots. A fetch accepted in cycle t that misses, with no older fetch
waiting and a fill slot free, requests its read in cycle t+3, the cycle in
which a hit would be answered. A fill is one AXI4 WRAP burst of four 16-byte
beats (section 8) that starts at the 32-byte half line holding the critical
word. The fetch that started the fill is answered with its word in the cycle
after the R beat holding it (critical word forwarding). Each row is written in
the cycle after its second beat, so the line can hit from the second cycle
after its last beat. Fetches younger than the miss are answered in order after
it, from the cache or from a later fill.

A fetch that finds its line already being filled is not answered from the
beats. It waits until the line has been written and is then looked up again.
If that fill failed, the fetch misses again and starts a new fill.

Waiting fetches and the fetches behind them are replayed in order, one per
cycle in which the arrays are free and no probe waits. A replayed fetch that
misses requests its read three cycles after its replay, as a new fetch does.
The replay starts in the first such cycle from:

* the cycle in which the older fetch is answered from a beat, for the fetches
  behind it,
* the second cycle after the last row write of the fill that the fetch waits
  for, or after the last beat when that fill fails,
* the third cycle after that row write or beat when the fetch waits for a free
  fill slot,
* the cycle in which a tag parity or data error of the fetch raises its event.

When a demand miss leaves the second slot free, the cache also checks the next
sequential line (line address plus 64, which wraps to line 0 at the top of the
address space). A next line that is absent, not being filled and outside the
device region is fetched as a prefetch, starting at its first half line. For a
demand fetch accepted in cycle t, the probe is looked up in the first cycle
from t+3 in which the arrays are free, and the prefetch requests its read three
cycles later, in cycle t+6 at the earliest. A pair that is not proven (section
7.3) makes no such check and no prefetch. A demand fetch that finds its line
being prefetched waits for that fill, which keeps the read class of a prefetch
(section 7.1).

Which way a fill replaces is not visible at the ports. Replacement takes an
invalid way first and otherwise the pseudo-LRU way, never a way that the other
slot is filling. A reference model should accept any fill of a line that the
core fetched or of the line after it.

4.3  Tag parity errors
----------------------

Tag parity is checked in all valid ways of the set on each fetch. A parity
error in any of them clears the valid bits of all four ways of the set, even
when another way hits, and raises ``EVT_TAG_PARITY``. The fetch is replayed and
misses. That miss is an error refetch, which takes one token and has the read
class of an error refetch (section 7). The fetch is answered from the refetch.
Other lines of the set are fetched again by ordinary demand misses.

Two cases start no refetch. When the fetched line is already being filled,
the replayed fetch waits for that fill, which brings a fresh copy, so no token
is taken. When the line lies in the device region, the fetch is answered as in
section 4.6.

The next-line probe of section 4.2 also reads the tags. A probe that finds a
parity error in a valid way clears the valid bits of all four ways of the set
and raises ``EVT_TAG_PARITY`` with the probed line address. The prefetch is
dropped, and no refetch or token follows, because no fetch waits for that
line.

Invalid ways are not checked, because their tags are not used and are
rewritten by the next fill of the way. After a reset the tag arrays hold
arbitrary values, and checking them would invalidate sets and drain the
token bucket for no fault.

4.4  Data errors
----------------

The SECDED syndrome of the word read from the hit way is computed before
delivery. A nonzero syndrome, single or double, squashes the fetch and all
younger fetches in flight, clears the valid bit of the line, and raises
``EVT_DATA_SINGLE`` or ``EVT_DATA_DOUBLE``. The cache then refetches the line
into the same way as an error refetch, which takes one token when the refetch
is decided. The fetch is answered from the refetch. A word with a nonzero
syndrome is not corrected in place and is not delivered.

The refetch cannot start at once when both fill slots are busy, when the line
now lies in the device region, or when a fill slot has just claimed the hit way
for another line of the set. The line is still invalidated and the event
raised, and the fetch is replayed. Its next miss is the error refetch, with its
token, or is answered as in section 4.6 when the line lies in the device
region.

For a fetch accepted in cycle t with no older fetch waiting, a data or tag
parity error raises its event in cycle t+3, the cycle in which the response
would have been due. A data error refetch that starts at once takes its token
in the same cycle. Both show in the registers from cycle t+4.

A single-bit error on a hit in an idle system delivers the corrected
instruction within 32 cycles of the fetch's acceptance (section 14).

4.5  Fill errors
----------------

A fill beat with RRESP SLVERR or DECERR fails the fill. The line stays
invalid, the remaining beats of the burst are discarded, and one
``EVT_FILL_ERROR`` is raised for the fill. The fetch that started the fill is
answered with ``error`` high, unless its word was already forwarded from an
OKAY beat before the first failed beat. Other fetches that need the line miss
again and start a new fill.

A failed demand fill or error refetch takes one token. A failed prefetch takes
none and has no effect other than the event, also when a demand fetch waits
for it. An error refetch that fails therefore takes two tokens in total, one
when it is decided and one for the error response.

4.6  Fetches in the device region
---------------------------------

Every fill and prefetch address is compared with the device region before a
read is requested, and no fill ever reads the device region. The check uses
the line address (bits [5:0] zero), and software must keep bits [5:0] of
``DEV_MASK_LO`` at zero. A demand fetch whose line lies in the device region is
answered with ``error`` high and raises ``EVT_DEVICE_FETCH``. It takes no token.
A prefetch into the device region is dropped without an event.

The region check is made when a fill is decided. Lines cached before the
device region registers were changed stay valid. Software writes the device
region registers only while no pair is in RUN or DRAIN.

5  Stores and Device Loads
==========================

5.1  Verified store release
---------------------------

Each pair has a store buffer of eight entries in program order, shared by
stores and device loads. An entry is allocated when the main core's data
request is accepted, and ``data_ready`` is low while the buffer is full. The
cycle in which a store was accepted is compared three cycles later (section
6.1), and a clean compare marks the store verified. Only verified stores are
written. They leave in program order as single-beat AXI4 writes (section 8),
and an entry is freed by its write response.

A verified store is committed work. It is always written, also while the pair
drains, and a pair reset waits for it. A store whose cycle mismatched, or
whose cycle is compared after a mismatch latched, is dropped and does not
reach AW or W.

5.2  Device loads
-----------------

A device load is issued as a single-beat AXI4 read with the pair's device-load
ID when all of these hold:

* its cycle has compared clean,
* every older store has received its write response,
* the pair is in RUN and no mismatch has latched (section 6.1),
* *(rollback build)* the replay slot is free.

Outside RUN a verified device load that has not been issued is dropped when it
reaches the head of the store buffer. Verified stores behind it are still
written in program order. The drop adds at most one cycle to a drain.

The data goes to the main core's ``load_rsp``, right-justified and zero-extended
from the byte lanes given by ``addr[3:0]`` and the size. The shadow core sees
it two cycles later. A device load is read once on the bus. Without
rollback a restart is a new run of the program, and its device loads are new
loads.

5.3  Write and read errors
--------------------------

A write response or a device load response is an error only when it is
SLVERR or DECERR, as for fills. EXOKAY counts as OKAY, although the block
makes no exclusive access. A write error raises ``EVT_STORE_ERROR`` with the
store address. The store is lost and the core is not told. A device load
answered with SLVERR or DECERR returns ``error`` high to the core and raises
``EVT_LOAD_ERROR`` with the load address.

Verified stores are held while a device load is outstanding, and a device
load issues only when no store awaits its write response. A store error and
a load response therefore never fall in the same cycle.

5.4  Replay slot
----------------

Each pair has one replay slot. When a device load is issued the slot records
its address, size and PC. The PC is that of the load's instruction, which is
the next PC of the last committed instruction at that time, because every
older instruction has committed before the load can issue. The load's data and
response status are added when the response arrives. The slot is freed only
when a committed final record carries the slot's PC, that is, when the load's
own instruction commits. A load issued before any final record has been
compared since the last pair reset leaves the slot without a PC, and the next
committed final record frees it. A pair reset clears the slot.

Both the recorded PC and the freeing use the commit point of section 6.1, the
compare of the final record. They must not use the output of the commit queue
or the golden file, which lag behind it. After an instruction of several
records the commit queue is still releasing when the load issues, and its
output still holds an older next PC. The slot would then record the older
instruction's PC, be freed by that instruction, and let a rollback read the
load twice (section 15).

In the base build the slot is captured and freed but does not answer a load,
and it is not visible at the ports.

*(rollback build)* The slot must be free before a device load issues, so a
load that finds it occupied waits at the head of the store buffer. Each
rollback arms a slot that holds a load, and the restored core then presents
that load again. The first device load that reaches the head of the store
buffer after the restart is checked against the armed slot, under the issue
conditions of section 5.2 other than the free slot. A load with the slot's
address and size is answered from the slot, data and error flag included,
with no bus read and no new event. A load that differs frees the slot, raises
``EVT_REPLAY_DIVERGE`` with its own address and issues normally from the next
cycle. A later rollback before the load's instruction commits arms the slot
again, and the load is answered from it again.

For a load accepted in cycle t whose older stores have all been answered, the
answer from the slot reaches the main core in cycle t+5. A diverging load
raises its event in t+5 and requests its read from t+5.

The main core's ``irq_defer`` rises in the second cycle of RESTORE when the
slot holds a load, and falls in the cycle after the compare of the load's own
final record. After a diverging load it stays high until the new load, which
takes the slot when it issues, has committed in the same way. After a pair
reset it falls in the cycle after the pair clear. The shadow core sees it two
cycles later.

A final record with the slot's PC (any final record when the slot has no PC)
that commits while the armed slot has not yet answered the replayed load, a
trap at that PC for example, leaves the slot occupied and ends in HELD,
because the slot would otherwise be freed and the load repeated. The pair is
fenced in the next cycle, and the drain ends in HELD with ``EVT_HELD``.

6  Lockstep Compare and Pair Control
====================================

6.1  Compare and commit
-----------------------

The comparator delays the main core's outputs by two cycles and compares them
with the shadow core's outputs. It compares three channels every cycle: the
fetch request, the data request and the retire record. Valid bits are always
compared, and the other fields of a channel when its valid is high. An output
that the main core presents in cycle t is compared in cycle t+3.

A cycle is compared as one unit. A store, a device load or a retire record is
accepted only if no channel of its cycle differs. Comparison runs only while
the pair is in RUN.

The first mismatch latches. From that cycle until the pair is back in RUN
nothing compared is accepted. A clean cycle that follows the mismatch cannot
move the commit point past the faulty instruction. In the same cycle the
main core's ``fetch_ready`` and ``data_ready`` go low, and the pair withdraws
its fill and device load requests, so no read of the pair is granted from the
cycle in which the mismatch latches. One cycle after the compare, the mismatch
raises one ``EVT_MISMATCH`` with the mask of the channels that differed. Later
mismatches raise no event until the pair is back in RUN.

Compared retire records enter the commit queue, which holds four records.
An instruction commits when its final record is compared clean. This is the
commit point for the store buffer, the replay slot and the retry window. Its
records then leave the commit queue on ``dcls_trace_o`` in program order, one
record per cycle, each exactly once, from the cycle after the commit. A
single-record instruction whose record the main core presents in cycle t
therefore appears on ``dcls_trace_o`` in cycle t+4. Records of an instruction
that is cut off by a mismatch are dropped and do not appear on
``dcls_trace_o``. *(rollback build)* Committed records also write the golden
file.

6.2  Pair states
----------------

The pair controller has six states (``mln_pair_state_e``). The table below
lists them with the code read in ``PAIR_STATUS``.

====  ===========  ============  ==============================================================
Code  State        Core rst_n    Meaning
====  ===========  ============  ==============================================================
0     RESET        low           pair clear done, cores held for at least 16 cycles
1     RUN          high          normal operation, compare on
2     DRAIN        low           fenced, outstanding work completes
3     RESTORE      low           *(rollback build)* golden words stream to both cores
4     HELD         low           cores held until a software pair reset
5     FENCED       low           cores held after an overdraw until a software pair reset,
                                 bucket and demotion not cleared
====  ===========  ============  ==============================================================

The main core's ``rst_n`` is high exactly in the cycles in which the pair is in
RUN. The fence is applied in the first cycle of each DRAIN. It puts both
cores in reset, flushes the fetch pipeline and the replay queue, frees each
fill slot whose read has not been granted (its way stays invalid), drops
uncompared store buffer entries, clears the delay lines, and stops the pair
from making any new read request or sending any store that was not verified
before the fence. The pair requests no read in the fence cycle. A read
granted before it is issued and counts as granted. A verified device load
that has not been issued is dropped as in section 5.2.

The drain is judged from the second cycle of DRAIN, so DRAIN lasts at least
two cycles. It is complete when all of these hold:

* every granted fill has written its last row or ended with an error
  response,
* the issued device load has been answered,
* the store buffer and the commit queue are empty,
* the cache signals no token take in that cycle.

Each of the first three conditions holds from the cycle after the event that
completes it: the write of a fill's last row (the cycle after its last beat
unless a forced scrubber read delays it), the last beat of a failed fill, the
R beat of the device load, the B response of the last store and the last
record on ``dcls_trace_o``. A failed demand fill or error refetch whose first
error beat is its last beat takes its token in the cycle after that beat,
which holds the drain for one more cycle.

Nothing that needs RUN is waited for. The last condition keeps the pair in
DRAIN until the bucket has reported the overdraw of every take. The overdraw
caused by an error beat that ends the last fill of a drain therefore still
arrives in DRAIN and decides the end of the drain.

The pair clear (section 12.2) is applied in the first cycle of RESET that
follows a drain, which is the first of the 16 reset cycles. *(rollback build)*
The golden file initialisation starts with the pair clear. A drain that ends
in RESTORE or HELD applies no pair clear, so the cache contents, the token
bucket, the replay slot and the retry count are kept. The comparator is
cleared in every cycle of RESTORE instead, which releases the mismatch latch
before the cores run again.

The table below lists the transitions.

==============  ==============================================  ==========  ==============================
From            Condition                                       To          Action
==============  ==============================================  ==========  ==============================
block reset     reset released                                  RESET       16-cycle count starts
RESET           16 cycles passed and ``PAIR_CTRL.HOLD`` clear   RUN         cores leave reset (base build)
RESET           16 cycles passed, ``PAIR_CTRL.HOLD`` clear      RESTORE     initial restore, no retry
                and golden file initialised                                 counted *(rollback build)*
RESET           software pair reset                             DRAIN       fence, the sequence restarts
RUN             mismatch latched                                DRAIN       fence, ``EVT_MISMATCH``
RUN             token taken with none left (overdraw)           DRAIN       fence, ``EVT_TOKEN_FENCE``
RUN             final record at the armed replay slot's PC      DRAIN       fence *(rollback build)*
                before the slot answered (section 5.4)
RUN, FENCED,    software pair reset                             DRAIN       fence
HELD, RESTORE
DRAIN           drain complete, and a software pair reset       RESET       pair clear
                started or joined the drain
DRAIN           drain complete after a mismatch with no         RESET       pair clear
                overdraw (base build)
DRAIN           drain complete after an overdraw, with no       FENCED      no pair clear
                software pair reset
DRAIN           drain complete after a mismatch, with the       RESTORE     *(rollback build)*
                retry count below 3 and golden state usable
DRAIN           drain complete after a mismatch, with the       HELD        ``EVT_HELD``
                retry count at 3 or golden state unusable                   *(rollback build)*
DRAIN           drain complete after a replay slot fault        HELD        ``EVT_HELD``
                                                                            *(rollback build)*
RESTORE         final word sent                                 RUN         retry count + 1 after a
                                                                            mismatch drain
RESTORE         golden double-bit error                         HELD        ``EVT_GOLDEN_DOUBLE``,
                                                                            ``EVT_HELD``
==============  ==============================================  ==========  ==============================

In RESET the 16-cycle count restarts on each entry. *(rollback build)* The pair
also stays in RESET until the golden file has been initialised (section 6.6).

An overdraw acts only in RUN and DRAIN. One reported in RUN, or in any cycle
of a drain, ends the drain in FENCED unless a software pair reset started or
joined that drain. A drain that a software pair reset started or joined always
ends in RESET, and an overdraw in it is ignored for the state, because the
pair clear refills the bucket. A software pair reset that acts in a cycle of
DRAIN, up to and including the cycle in which the drain is complete, joins the
drain and does not restart it.

The first overdraw of each fence, in RUN or in DRAIN, raises
``EVT_TOKEN_FENCE``, also when a software pair reset then decides the end of
the drain. The event is raised in the cycle after the bucket reports the
overdraw, or one cycle later when ``EVT_MISMATCH`` takes the control event
source in that cycle.
Later overdraws in the same drain raise no event, and entry into FENCED raises
none.

The control event source raises at most one event per cycle. Events that fall
due in one cycle are raised in this order, one per cycle: ``EVT_MISMATCH``,
``EVT_TOKEN_FENCE``, ``EVT_GOLDEN_SINGLE`` or ``EVT_GOLDEN_DOUBLE``,
``EVT_HELD``. Only two pairs can meet. A mismatch and the first overdraw are
described above. A golden word with a double-bit error in cycle w raises
``EVT_GOLDEN_DOUBLE`` in w+1, the first cycle of HELD, and ``EVT_HELD`` in
w+2. Otherwise ``EVT_HELD`` is raised in the first cycle of HELD, and a golden
error in the cycle after its word. Golden errors arrive only in RESTORE, where
nothing else is raised.

6.3  Mismatch sequence without rollback
---------------------------------------

In the base build a mismatch fences the pair, drains it, clears it and
restarts both cores at their reset vector. The table below gives the timing
for a main core output in cycle t that differs from the shadow core's output
in t+2. Cycle d is the first cycle in which the drain is complete.

===========  ==============================================================
Cycle        At the ports
===========  ==============================================================
t            main core presents the differing output
t+2          shadow core presents its output
t+3          mismatch latched, main ``fetch_ready`` and ``data_ready`` low,
             fill and device load requests withdrawn
t+4          state DRAIN, fence, main ``rst_n`` low, no new AXI read request,
             ``EVT_MISMATCH`` raised
t+5          mismatch record queued, if the record queue has room
t+6          shadow ``rst_n`` low
d+1          pair clear applied, state RESET, first of the 16 reset cycles
d+17         state RUN, main ``rst_n`` high, ``fetch_ready`` and ``data_ready`` high
d+19         shadow ``rst_n`` high
===========  ==============================================================

The earliest d is t+5, when there is nothing to drain. The pair clear then
falls in t+6, the main core leaves reset in t+22 and the shadow core in t+24.
Records committed before the mismatch can still leave on ``dcls_trace_o``
during the drain. The shadow core runs for two cycles after the main core's
reset, and its outputs in those cycles are not compared. Comparison restarts
in the first RUN cycle, and it sees idle outputs on both sides for its first
three compares, because both cores have been in reset for far longer than the
skew. A pair that returned to RUN less than three cycles after the fence would
compare stale shadow outputs and raise a mismatch with no fault. After the
restart the cores run the program from its start, and the verified retire
stream continues with the program's first instruction.

6.4  FENCED, HELD, pair reset and hold
--------------------------------------

A pair that takes a token with none left (overdraw, section 7.2) is fenced and
drained, and then stays in FENCED with both cores in reset and
``irq_fatal_o[p]`` high. A pair in HELD behaves the same way. A software pair
reset is the only way out of FENCED and HELD.

Entry into FENCED does not clear the pair. The overdraw leaves the bucket
empty and the pair demoted, and the bucket is not refilled until the next pair
clear (section 7.2). ``PAIR_STATUS`` of a fenced pair therefore shows no token
and the demotion for as long as the pair is fenced. The pair clear of the
software pair reset that ends the fence fills the bucket and removes the
demotion.

A software pair reset is started by writing 1 to ``PAIR_CTRL.RESET``. It runs
the fence, drain, clear and 16-cycle reset from any state and always ends in
RESET and then RUN, also when an overdraw arrives during its drain (section
6.2). It does not touch the registers, the record queues, the counters or any
other pair. For a write whose access phase is in cycle a, the pair is in DRAIN
from cycle a+2. *(rollback build)* RESET is followed by the restore of the
reset state (section 6.5.1). A software pair reset in RESTORE cuts the stream,
and the cores discard the words they received.

``PAIR_CTRL.HOLD`` keeps a pair in RESET, with its cores in reset, for as long
as it is set. HOLD acts only in RESET. Setting it in RUN has no effect until
the next reset, so software stops a pair by writing RESET and HOLD as 1 in one
write. When a write with its access phase in cycle a clears HOLD after the 16
cycles have passed, the pair is in RUN from cycle a+2 (in RESTORE in the
rollback build, once the golden file is initialised).

6.5  Rollback
-------------

*(rollback build)* A mismatch runs this sequence:

1. Fence and drain as in section 6.2, without a pair clear.
2. Restore: the 81 golden words are read, corrected through a SECDED decoder
   and sent to both cores, one per cycle (section 6.6.3). A corrected
   single-bit error raises ``EVT_GOLDEN_SINGLE`` with the syndrome and, in the
   set field, the target. A double-bit error ends the restore in HELD.
3. Release: both cores leave reset and the retry count increments.

The restore level (``ctrl_golden_restore_i``) is high in every cycle of
RESTORE. The table below gives the timing for a main core output in cycle t
that differs from the shadow core's output in t+2. Cycle d is the first cycle
in which the drain is complete, and the first restore word comes two cycles
after the level rises, or four when a golden write is still under way.

===========  ==============================================================
Cycle        At the ports
===========  ==============================================================
t to t+6     as in section 6.3
d+1          state RESTORE, restore level high, ``rollback_started`` pulse,
             no pair clear
d+3          first restore word (target 0) to the main core, d+5 at the latest
d+83         final word (target 80, ``restore.last``), d+85 at the latest
d+84         state RUN, main ``rst_n``, ``fetch_ready`` and ``data_ready`` high,
             retry count incremented, ``restore_done`` pulse, d+86 at the latest
d+86         shadow ``rst_n`` high, d+88 at the latest
===========  ==============================================================

The earliest d is t+5, so with nothing to drain the main core leaves reset in
t+89 and the shadow core in t+91, or t+93 at the latest. This leaves 27
cycles of the 120-cycle restart budget (section 14) for drain cycles in which
the pair has no AXI read or store outstanding.

The retry count clears when K instructions (``RETRY_WINDOW``) have committed
without a mismatch since the pair last entered RUN. It reads zero from the
second cycle after the compare of the K-th final record. A nonzero K written at
or below the commits made since the pair entered RUN clears the count from the
second cycle after the write's access phase. K = 0 turns the window off, and
the count then clears only with a pair clear or a block reset. A mismatch drain
that ends with the retry count at 3 ends in HELD, so a pair runs its first try
and three retries. A mismatch while the golden state is unusable also ends in
HELD. The comparator is off during DRAIN and RESTORE, and a second fault in
that window does not start a second rollback.

The restore of the reset state that follows every block and pair reset counts
no retry. ``rollback_started`` pulses in the first cycle of RESTORE after a
mismatch drain, and ``restore_done`` in the first cycle of RUN after that
restore. Neither pulses for the restore of the reset state, nor on the way
into HELD. ``RECOVERY`` counts these pulses (section 11.2).

6.5.1  Release after a reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

*(rollback build)* After a block or pair reset the cores are released through
a restore of the reset state, RESET to RESTORE to RUN. The pair enters RESTORE
in the first cycle in which the 16 reset cycles have passed, HOLD is clear and
the golden file reports its initialisation done. The initialisation takes 64
cycles (section 6.6.1), so it decides the length of RESET. The table below
gives the timing, with cycle 0 the first cycle after the block reset and cycle
p the cycle of the pair clear, both with HOLD clear.

===========  ==========================  ===========================
Event        After a block reset         After a pair clear in p
===========  ==========================  ===========================
RESTORE      65                          p+66
first word   67, 69 at the latest        p+68, p+70 at the latest
RUN          148, 150 at the latest      p+149, p+151 at the latest
===========  ==========================  ===========================

The pair clear falls in the cycle after the drain is complete, so a software
pair reset releases the main core 150 cycles after the end of its drain at
the earliest, against 17 in the base build.

6.6  Golden file
----------------

*(rollback build)* The golden state is x1 to x31, f0 to f31, the 16 CSR
slots, the next PC and the retire count, 81 words in all. Each word is a
(72,64) SECDED codeword. Its value changes only by committed records: a
register write to its word, a CSR write to its slot, the final record's
``next_pc`` to the PC word, and one count per committed instruction. A write
to x0 is ignored. Besides these, a word with a single-bit error is written
back corrected, with its own value, by the restore stream and the scrubber
(sections 6.6.3 and 6.6.4).

After each block reset and each pair reset all 81 words are written with
defined values and valid check bits: the pair's reset vector
(``boot_addr_i[p]``) in the PC word, and zero in each register, CSR slot and
the retire count. The register words sit in a register file with one write
port, at the row equal to their restore target, so initialisation takes 64
cycles. The pair stays in RESET until it is finished. A rollback soon after a
reset therefore restores the reset state.

6.6.1  Timing
~~~~~~~~~~~~~

The golden file registers each record from the commit queue and encodes and
writes its words in the next cycle. The table below gives the timing of the
golden file's own ports. Cycle c is the cycle of a record on the commit port,
r the first cycle with the restore level high, a the cycle of a scrub
acknowledge and p the cycle of an initialisation pulse.

==================================  ==============================================================
Event                               Timing
==================================  ==============================================================
words of a record written           at the end of c+1, seen by a read from c+2
first restore word                  r+2 when nothing is in flight, r+4 at the latest
restore words                       one per cycle, targets 0 to 80, ``last`` on target 80
scrub read                          a
scrub event and write-back          a+2
unusable flag set                   a+3
initialisation after a pulse        ``golden_ctrl_init_done_o`` low from p+1 to p+64
initialisation after a block reset  ``golden_ctrl_init_done_o`` low in the first 64 cycles
==================================  ==============================================================

The first word waits until the record in the write stage, a fold of the
retire count and every scrub read have finished. A fold or a scrub write-back
that is under way when the level rises delays the first word to r+4.

6.6.2  Retire count
~~~~~~~~~~~~~~~~~~~

The retire count is held as a (72,64) base word and a 4-bit delta with a code
of its own, and its value is the sum of the two. Each committed instruction
adds one to the delta. When the delta reaches 4, a fold corrects the base,
adds the delta and encodes the sum, in one pipeline stage each, and the delta
restarts at the count of that cycle. A fold takes three cycles, and the delta
stays at 6 or below because the fold does not start while the restore level
is high. The restore sends base plus delta in full as target 80.

The delta codeword holds the delta in bits [3:0] and check bits in [7:4]. The
table below gives the column of each data bit. Check bit k is the XOR of the
data bits whose column has bit k set, and check bit k has column 1 << k.

========  ======
Data bit  Column
========  ======
0         0b0111
1         0b1011
2         0b1101
3         0b1110
========  ======

Every odd-weight syndrome of the delta is a single error, and a nonzero
even-weight syndrome is a double error. A count rewrites the delta and a fold
rewrites the base, and a single-bit error in the rewritten word is corrected
there. Unless a restore word or scrub read of target 80 has already reported
that error, its syndrome is held and reported once, as a single error, by the
next such read. One upset is therefore reported once. A double error is
written back with check bits 0 and 1 inverted, so the word still decodes as a
double error. For target 80 the error report and the scrub event carry the base
syndrome, else the delta syndrome in bits [3:0], else a held syndrome. A
double error in either word makes target 80 uncorrectable.

6.6.3  Restore stream
~~~~~~~~~~~~~~~~~~~~~

While ``ctrl_golden_restore_i`` is high the golden file sends targets 0 to 80
on consecutive cycles. Each word is corrected through a SECDED decoder. A word
with a single-bit error is sent corrected, and ``golden_ctrl_error_o`` reports
its target and syndrome in the same cycle with ``uncorrectable`` clear. The
corrected word is written back in place at the end of that cycle if the level
is still high, so the error is reported once and the next restore finds the
word clean. Nothing commits during RESTORE and the register file write port
is free, so the write-back does not lengthen the stream. A word with a
double-bit error is not sent. It is reported with ``uncorrectable`` set, and
no later word and no ``last`` follows. The words and reports come
from flops, and their valid and ``last`` flags are qualified by the level in
the same cycle, so nothing is sent once the level is low. A stream cut by the
level starts again from target 0 at the next rise. After target 80 or a
double error nothing more is sent until the level has dropped and risen
again.

6.6.4  Scrub port
~~~~~~~~~~~~~~~~~

A scrub request is acknowledged in its own cycle when the restore level is
low, no initialisation runs and no initialisation pulse is present. The golden
file takes one request per cycle and raises at most one event per cycle. A
word with a single-bit error raises ``EVT_GOLDEN_SINGLE`` and is written back
corrected. A double-bit error raises ``EVT_GOLDEN_DOUBLE`` and sets the
unusable flag until the next initialisation. The word keeps its error, so
every later scrub read of it raises ``EVT_GOLDEN_DOUBLE`` again, once per
sweep. The event carries the syndrome
and the target in its set field, with all other fields zero.

The write-back of a word is cancelled when a committed record writes that word
in cycles a to a+2, which is a record presented on the commit port from a-1
to a+1. For target 80 every count and every fold in cycles a and a+1 counts
as such a write. In cycle a+2 a count or a fold takes priority over the
write-back of the word it rewrites (the delta or the base), and the
write-back of the other word still lands. The event is raised in every case.

Commits keep the write port of the register file. A write-back to a register
word that meets a record for another register in cycle a+2 waits, and is
written in the first later cycle in which no record writes the register file.
A record for its own register cancels it while it waits. One write-back waits
at a time, and a second one that meets a record meanwhile is dropped. A
write-back that still waits when a restore stream starts lands in the
stream's first cycle, which reads the PC word, before any register is read.

Records that arrive during an initialisation are ignored, and scrub requests
are not acknowledged.

7  Fill Arbitration and Token Buckets
=====================================

7.1  Arbitration
----------------

Each pair has three read sources: the two fill slots (AXI read kinds 0 and 1)
and the device load (kind 2). Inside a pair the classes are served in this
order, highest first: device load, error refetch, demand fill, prefetch. Of
two fill slots of the same class, slot 0 goes first. At most one read is
granted per cycle, and a read granted in cycle t is presented on AR in cycle
t+1.

Between pairs, grants are weighted round-robin. Pair p has a weight of 1 to 4
(``ARB_WEIGHT``) and keeps the grant for up to that many consecutive grants
while it may be granted. After the block reset the round-robin order starts at
pair 0. A pair that is not in RUN gets no grant and is not counted as waiting.
A weight written in an APB access phase in cycle t acts on grants from cycle
t+2.

The turn and the choice are made only among the pairs that may be granted in
the cycle. These are the waiting pairs and, when no pair is waiting, the
demoted pairs that section 7.2 allows. A pair that requests but may not be
granted, because it is held (section 7.3) or is demoted with a read in flight,
gives up the turn, which passes on in round-robin order. A read is therefore
granted in every cycle in which the AR register is free and some pair may be
granted.

A pair is waiting while it is in RUN, requests a read, is not demoted (section
7.2) and is not held as an unproven pair (section 7.3). Every waiting pair is
granted within four grants, its own included. The arbiter keeps a wait count
per pair, the number of grants to other pairs since it started waiting, and
restarts it whenever the pair stops waiting. A waiting pair has a slack of 3
minus its wait count. The weighted choice stands only when, for k = 0, 1 and
2, at most k of the other waiting pairs have a slack of k or less. Otherwise
the pair with the least slack is granted, ties broken in round-robin order.

When other pairs request, the four-grant bound takes precedence over the
weights. A pair with a weight of 4 gets at most two consecutive grants while
the three other pairs request, and at most three while two other pairs
request.

7.2  Token buckets
------------------

Each pair has a token bucket of depth D (``BUCKET`` [3:0], 1 to 15). The
bucket counts the tokens it has spent and holds D minus that count, or no
token when the count is D or more. The spent count is zero after a block
reset and after a pair clear. While it is not zero a refill counter runs, and
each time the counter reaches P (``BUCKET`` [31:16]) the spent count drops by
one and the counter restarts. The counter is held at zero while the spent
count is zero, and the first refill comes P cycles after the first take. A
refill in the same cycle as a take counts as an available token. The table
below lists what takes a token.

=============================================  ======  ==============================
Case                                           Tokens  When
=============================================  ======  ==============================
error refetch after a data error               1       the cycle after the decision
error refetch after a tag parity invalidation  1       the cycle after the decision
demand fill ending in an error response        1       the cycle after the error beat
error refetch ending in an error response      1       the cycle after the error beat
prefetch ending in an error response           0
device load or store error                     0
=============================================  ======  ==============================

A pair is demoted while its spent count is not zero, and promoted when the
count returns to zero. The arbiter treats a pair as demoted already in the
cycle of its take. A demoted pair is granted only when it has no read in
flight (section 7.3 gives the cycles) and no pair is waiting in the sense of
section 7.1. A held request is no request for this rule. Two tokens can be taken in one cycle, and both count.

A token taken with none left is an overdraw, which the bucket reports in the
cycle after the take. An overdraw empties the bucket, and the spent count
becomes the larger of D and its old value. The pair is then fenced (section
6.2).

A change of D acts at once, and the spent count is kept. When D is lowered to
the spent count or below, the bucket shows no token until enough refills have
brought the count below D, and a take before that is an overdraw. When D is
raised, the bucket holds the new D minus the spent count. For example, a
bucket of depth 8 with three tokens spent shows no token when D is lowered to
2, and five tokens when D is raised back to 8.

From an overdraw until the next pair clear the bucket is not refilled, and
its refill counter stays at zero. An overdraw always fences the pair, and the
fence ends only through a pair clear, so a fenced pair shows no token and
stays demoted until software resets it. The pair clear then fills the bucket
and restarts the refills.

``PAIR_STATUS`` shows the tokens and the demotion of each pair.

7.3  Unproven pairs
-------------------

A pair is proven once one of its fills has ended with no SLVERR or DECERR
beat. EXOKAY counts as OKAY here, as it does for the line (section 4.5). The
block reset and the pair clear leave a pair unproven, and device loads do not
prove it. The proof takes effect in the cycle after the last beat of that
fill, so a grant or a next-line check in the cycle of the last beat still
sees the pair unproven.

A pair has failed once a beat of one of its fills has answered SLVERR or
DECERR. The failure takes effect in the cycle after that beat. The block
reset and the pair clear remove it. Two rules keep an unproven pair from
crowding the R channel:

* An unproven pair makes no next-line prefetch (section 4.2). It prefetches
  again from its first demand miss after it is proven.
* While at least one pair is proven, an unproven pair that has failed is
  granted only when it has no read in flight. Such a pair is held while it
  has a read in flight and is then not waiting in the sense of section 7.1.

A read is in flight from the cycle after its grant up to and including the
cycle of its last R beat, so a pair whose only read ends in cycle t can be
granted again from cycle t+1. The same count is used for demoted pairs
(section 7.2).

After the block reset no pair is proven, so every pair starts with demand
fills only and the cold-start burst holds no prefetch. A healthy pair is
never held, also after a pair clear while its first fill is in flight. While
another pair is proven, a pair that comes out of its pair reset into an error
storm keeps at most one read on the R channel from its first error beat and
makes no prefetch, while the pairs that run cleanly keep theirs. After a
block reset, or a pair reset of every pair, no pair is proven and the hold
does not act until the first clean fill ends. The hold and the demotion of
section 7.2 act together. A demoted pair is held to one read in flight in any
case.

8  AXI4 Master Behaviour
========================

8.1  IDs
--------

The ID is {pair[1:0], kind[1:0]}. The table below lists the kinds.

=========  ======  ===================================  ===========================
Channel    Kind    Source                               Outstanding per ID
=========  ======  ===================================  ===========================
read       0       fill slot 0                          1
read       1       fill slot 1                          1
read       2       device load                          1
read       3       not used
write      0       store stream                         up to 8
write      1 to 3  not used
=========  ======  ===================================  ===========================

8.2  Transfer forms
-------------------

The table below gives the address channel fields of each transfer.

==============  ==============================  ======  ======  =======  ======  ======
Transfer        Address                         LEN     SIZE    BURST    CACHE   PROT
==============  ==============================  ======  ======  =======  ======  ======
fill            critical half line, 32-byte     3       4       WRAP     0b1111  0b100
                aligned
prefetch        first half of the line          3       4       WRAP     0b1111  0b100
device load     load address                    0       size    INCR     0b0000  0b000
store           store address                   0       size    INCR     (1)     0b000
==============  ==============================  ======  ======  =======  ======  ======

(1) 0b0000 (device) when the address is in the device region, else 0b1111.

A fill wraps within its 64-byte line. Beats 0 and 1 form the row of the half
line addressed, and beats 2 and 3 the row of the other half line. For a store,
WDATA is the core's ``wdata`` in both 64-bit halves, WSTRB has the bytes from
``addr[3:0]`` to ``addr[3:0]`` + size - 1 set, and WLAST is high. A device load
takes its data from RDATA in the same byte lanes.

8.3  Ordering and flow control
------------------------------

ARVALID, AWVALID and WVALID stay high with stable payload until accepted. The
AW and W of one store are presented in the same cycle, and each is held until
its own ready. W transfers follow the order of AW. Stores of one pair are
written in program order. Stores of different pairs are taken round-robin,
and their order is free. The pair whose store is taken next is chosen one
cycle ahead, so a pair's write ready never depends on its own request in the
same cycle. A pair that writes alone can issue one store per cycle.

Buffer space for each ID is reserved before its request is issued.
``axi_r_ready_o`` and ``axi_b_ready_o`` are therefore high in all cycles outside
reset. R beats of different IDs may interleave in any way, and responses are
routed by ID. R beats reach the pairs in their handshake cycle, without a
register. The master makes no exclusive or locked access.

9  Background Scrubber
======================

*(scrubber build, not in this build)* Each pair has a scrubber. It walks the
256 cache rows, checking in each read the row of all four ways and the four
tags of the set, and then the 81 golden words (full build). It uses an array
cycle that the fetch pipeline leaves idle. After ``SCRUB_INTERVAL`` (N) cycles
without one it takes a forced cycle, which wins over a fetch read and over a
fill row write. A full sweep therefore ends within 256 x (N + 1) + 81 cycles
plus the pipeline depth, however busy the fetch port is. The golden scan
pauses while the pair is in RESTORE.

9.1  Sweep order and timing
---------------------------

Rows are read in ascending order from 0 to 255, one row per acknowledged read.
In the full build the golden targets 0 to 80 follow in ascending order, and
the next sweep then starts again at row 0. The cache sweep runs in every pair
state.

Each row is first requested as an unforced read, which the cache takes only in
a cycle in which its arrays are free. A row request that is first presented in
cycle s and not acknowledged turns forced in cycle s+N. The cache acknowledges
a forced read in the cycle it is presented unless its event queue is full
(section 9.2). The count of N therefore starts with each new row request and
restarts after each acknowledge, and it does not run during the golden scan.
The request is driven from flops, so the next row is requested in the cycle
after an acknowledge.

When row 255 is acknowledged in cycle a, the golden scan waits until the cache
can raise no further scrub event. The first golden target is requested in the
cycle after the first cycle, from a+5 on, in which the cache raises no scrub
event. The golden file takes one target per cycle while it acknowledges, and
a target is requested until it is acknowledged.

A sweep starts in the first cycle after a block reset, in the cycle after a
pair clear, and otherwise in the cycle in which the previous sweep ends. It
ends with a one-cycle ``sweep_done`` pulse (counted in ``RECOVERY``) in the
cycle after the acknowledge of its last read, which is row 255 in the
scrubber build and target 80 in the full build. A sweep that a reset or a
pair clear cuts off raises no pulse.

The table below gives the sweep time from the first cycle of a sweep to its
pulse with the fetch port busy in every cycle. The pipeline depth is the wait
for the cache's last events before the golden scan.

==============  ===========================  ====================
Build           Sweep time (cycles)          Pipeline depth
==============  ===========================  ====================
Scrubber build  256 x (N + 1)                0
Full build      256 x (N + 1) + 81 + 5       5
==============  ===========================  ====================

These times are upper bounds, reached when every row waits for its forced
read. A sweep can take one cycle longer for each cycle in which the cache
raises a scrub event, because the cache refuses reads while its event queue
is full, and for each cycle in which the golden scan is paused or a golden
request is not acknowledged. When N changes during a sweep, the largest value
applies.

9.2  Findings
-------------

The table below gives the scrubber's response to each error.

==================================  ====================================  ====================
Error                               Response                              Event
==================================  ====================================  ====================
tag parity, any valid way           set invalidated                       ``EVT_SCRUB_TAG``
data single or double, valid way    line invalidated                      ``EVT_SCRUB_DATA``
golden single-bit                   corrected by a write-back             ``EVT_GOLDEN_SINGLE``
golden double-bit                   golden state unusable, fatal          ``EVT_GOLDEN_DOUBLE``
                                    interrupt
==================================  ====================================  ====================

The scrubber does not refetch and takes no token. A way that was filled or
invalidated after the scrubber read it is skipped.

The cache's scrub port behaves as follows. A forced read that meets a fill
row which has already waited one cycle is acknowledged at once, and the array
read takes place in the next cycle. A read that finds faults in several ways
invalidates them together and raises their events one per cycle. A read is
acknowledged only while the cache can hold the findings of every read still
in flight, four at most, so no finding is lost. A golden state marked
unusable stays so until a block or pair reset, and the next mismatch ends in
HELD. A golden word with a double-bit error is reported again by every sweep
until that reset (section 6.6.4).

Cache and golden findings share event source 4. The scrubber forwards each
finding in the cycle in which it arrives, without a buffer, and the two kinds
never arrive in the same cycle. The golden scan starts only after the cache
has raised every finding of the sweep's rows. The golden file must raise the
finding of a scrub read acknowledged in cycle g in a cycle from g+1 to g+4,
because the first row of the next sweep can raise its first event in g+5.

9.3  Pause, clear and reset
---------------------------

The golden request is held low in every cycle of RESTORE, and the scan
resumes at the target where it stopped. The cache sweep goes on during
RESTORE. A pair clear restarts the sweep at row 0 in the next cycle. The read
requested in the cycle of the clear can still be acknowledged, and its
findings are raised. A block reset restarts the sweep at row 0 in the first
cycle after the reset.

10  Fault Collection
====================

10.1  Events
------------

Each pair has five event sources. The table below lists them in their push
order.

=====  ==================  ===============================================
Index  Source              Events
=====  ==================  ===============================================
0      fetch               fetch pipeline errors
1      fill                fill errors
2      store               store buffer and device load errors
3      control             comparator, pair controller and restore
4      scrubber            scrubber findings
=====  ==================  ===============================================

Each source raises at most one event per cycle. The table below lists the
event types (``mln_event_e``) with their fields. Fields that do not apply are
zero.

====  ======================  ======  ====================  ====  ====  ===========================
Code  Type                    Source  Syndrome              Way   Set   Address
====  ======================  ======  ====================  ====  ====  ===========================
0     ``EVT_NONE``            none
1     ``EVT_TAG_PARITY``      0       [3:0] ways with bad         yes   fetch address
                                      parity
2     ``EVT_DATA_SINGLE``     0       SECDED syndrome       yes   yes   fetch address
3     ``EVT_DATA_DOUBLE``     0       SECDED syndrome       yes   yes   fetch address
4     ``EVT_FILL_ERROR``      1                             yes   yes   line address, [5:0] zero
5     ``EVT_DEVICE_FETCH``    0                                   yes   fetch address
6     ``EVT_MISMATCH``        3       [0] fetch, [1] data,
                                      [2] retire
7     ``EVT_STORE_ERROR``     2                                         store address
8     ``EVT_LOAD_ERROR``      2                                         load address
9     ``EVT_REPLAY_DIVERGE``  2                                         new load address
10    ``EVT_TOKEN_FENCE``     3
11    ``EVT_HELD``            3
12    ``EVT_SCRUB_TAG``       4       [3:0] ways with bad         yes   row address (2)
                                      parity
13    ``EVT_SCRUB_DATA``      4       SECDED syndrome       yes   yes   half-line address (3)
14    ``EVT_GOLDEN_SINGLE``   3, 4    SECDED syndrome             (1)
15    ``EVT_GOLDEN_DOUBLE``   3, 4    SECDED syndrome             (1)
====  ======================  ======  ====================  ====  ====  ===========================

(1) The set field holds the golden word's restore target (0 to 80). Golden
errors found during a restore come from source 3, and those found by the
scrubber from source 4.

(2) Bits [12:5] hold the row index (set and half line), every other bit is
zero, because the tags of the set cannot be trusted.

(3) The tag bits hold the way's tag as read, bits [12:5] the row index and
bits [4:0] zero.

10.2  Records and counters
--------------------------

Each pair has a record queue of four entries, and a storm in one pair cannot
push out another pair's records. The events of a pair raised in one cycle are
pushed in source order as space allows. A pop that acts in the same cycle
(section 11) frees its entry first. Each event that finds the queue full
increments the pair's lost count, which saturates at 255.

Each event also increments its pair's 16-bit saturating counter of its type,
whether its record was kept or lost. An event of type ``EVT_NONE`` is ignored.
It makes no record, is not counted and is not lost, so the counter of
``EVT_NONE`` stays zero. ``PAIR_CTRL.CLR_COUNTERS`` clears the pair's counters
and lost count, and the events of the cycle in which the clear acts are
counted after it.
Records stay queued until popped. Neither a pair reset nor a clear of the
counters removes a record.

An event raised in cycle e is visible in the registers from cycle e+1.
Software reads ``RECORD_W0`` to ``RECORD_W2`` and then writes ``RECORD_POP``.
``RECORD_W0``, ``RECORD_W1`` and ``RECORD_W2`` read zero when the queue is
empty.

10.3  Interrupts
----------------

``irq_error_o[p]`` is high while pair p's record queue is not empty. It
changes in the same cycle as the count in ``RECORD_STATUS``.
``irq_fatal_o[p]`` is high while pair p is FENCED or HELD or its golden state
is unusable. It follows ``PAIR_STATUS`` one cycle later, so it rises in the
second cycle of FENCED. The irq_fatal bit of ``PAIR_STATUS`` has the same
delay.

11  Register Map
================

The registers sit on APB4 with zero wait states. PREADY is high in each
access phase outside reset and low while the block is in reset. PPROT is
accepted and ignored, and so is PSTRB on a read. PADDR, PWRITE, PWDATA and
PSTRB are taken in the setup phase and must hold through the access phase, as
APB4 requires. Reserved bits read zero, and writes to them are ignored. A read
returns the register values of its access-phase cycle. A write changes its
register in the cycle after its access phase a. The commands
``PAIR_CTRL.RESET``, ``PAIR_CTRL.CLR_COUNTERS`` and ``RECORD_POP`` act in a+1
like an event of that cycle, so their result shows in the registers and on
``irq_error_o`` from a+2, the earliest access phase of the next access.

An access ends with PSLVERR, and a write then changes nothing, in these cases:

* an address that no register occupies (section 11.2),
* an address with bits [1:0] not zero,
* a write to a read-only register,
* a write with PSTRB other than 4'hF,
* a write with an illegal field value (a weight of 0 or above 4 in any of the
  four fields of ``ARB_WEIGHT``, a bucket depth of 0, a refill period of 0, or
  a scrub interval of 0).

A read that ends with PSLVERR returns zero. A read of the write-only
``RECORD_POP`` returns zero without error.

11.1  Global registers
----------------------

The table below lists the global registers.

======  ==================  ======  ==================================================  ===============
Offset  Name                Access  Fields                                              Reset
======  ==================  ======  ==================================================  ===============
0x000   ``ID``              RO      [31:0] identifier                                   0x4D4C4E31
0x004   ``BUILD``           RO      [0] ROLLBACK_EN, [1] SCRUBBER_EN, [6:4] NUM_PAIRS   0x00000040
0x010   ``DEV_BASE_LO``     RW      [31:0] device base [31:0]                           0x40000000
0x014   ``DEV_BASE_HI``     RW      [7:0] device base [39:32]                           0x00000000
0x018   ``DEV_MASK_LO``     RW      [31:0] device mask [31:0]                           0xC0000000
0x01C   ``DEV_MASK_HI``     RW      [7:0] device mask [39:32]                           0x000000FF
0x020   ``ARB_WEIGHT``      RW      [4p+2:4p] weight of pair p, 1 to 4                  0x00001111
0x024   ``BUCKET``          RW      [3:0] depth D, 1 to 15, [31:16] refill period P,    0x01000008
                                    1 to 65535
0x028   ``RETRY_WINDOW``    RW      [15:0] K, 0 to 65535                                0x00000040
0x02C   ``SCRUB_INTERVAL``  RW      [15:0] N, 1 to 65535                                0x00000040
======  ==================  ======  ==================================================  ===============

An address is inside the device region when ((address XOR device base) AND
device mask) is zero. ``RETRY_WINDOW`` and ``SCRUB_INTERVAL`` have no effect in
the base build.

The refill period and the weights can be changed under traffic. A new refill
period takes effect one cycle after the register changes. A new depth acts at
once on the spent count of each bucket (section 7.2). The depth should be
changed only while the pairs are held in reset, because a lower depth can
leave a pair with no token and fence it at its next take.

11.2  Pair registers
--------------------

Each pair has a window at 0x100 + 0x40 p. The table below lists the registers
at their offset inside the window.

======  ==================  ======  ==========================================================  ======
Offset  Name                Access  Fields                                                      Reset
======  ==================  ======  ==========================================================  ======
0x00    ``PAIR_CTRL``       RW      [0] RESET, write 1 to start a pair reset, reads 0,          0
                                    [1] HOLD, [2] CLR_COUNTERS, write 1 to clear the pair's
                                    event counters, lost count and recovery counts, reads 0
0x04    ``PAIR_STATUS``     RO      [2:0] state, [5:4] retry count, [8] demoted, [15:12]        (1)
                                    tokens, [16] golden unusable, [17] irq_error,
                                    [18] irq_fatal
0x08    ``RECORD_STATUS``   RO      [2:0] records queued (0 to 4), [15:8] lost records          0
0x0C    ``RECORD_W0``       RO      head record: [3:0] type, [11:4] syndrome, [13:12] way,      0
                                    [20:14] set, [25:24] pair
0x10    ``RECORD_W1``       RO      head record address [31:0]                                  0
0x14    ``RECORD_W2``       RO      [7:0] head record address [39:32]                           0
0x18    ``RECORD_POP``      WO      write any value to remove the head record                   0
0x1C    ``RECOVERY``        RO      [7:0] rollbacks started, [15:8] restores completed,         0
                                    [31:16] scrubber sweeps completed
0x20    ``COUNTER_k``       RO      at 0x20 + 4k for k = 0 to 7: [15:0] counter of event        0
                                    type 2k, [31:16] counter of type 2k + 1
======  ==================  ======  ==========================================================  ======

(1) Just after a block reset ``PAIR_STATUS`` reads 0x00008000 (state RESET,
eight tokens). Everything from 0x200 up is unmapped, as are 0x008, 0x00C and
0x030 to 0x0FC. A pop of an empty queue has no effect.

``RECOVERY`` counts the recoveries of the pair. A rollback is counted when the
pair enters RESTORE from the drain of a mismatch, and a restore when the
restore of such a rollback ends in RUN, so a restore that ends in HELD is not
counted. The restore of the reset state after a block or pair reset counts in
neither field. A sweep is counted when the scrubber completes a sweep
(section 9). Each field saturates at its largest
value (255, 255 and 65535). A count made in cycle e is visible in the register
from cycle e+1. ``PAIR_CTRL.CLR_COUNTERS`` clears the three fields, and a
rollback, restore or sweep in the cycle in which the clear acts is counted
after it. A pair reset leaves the fields unchanged. The rollback and restore
counts stay zero without the rollback build, and the sweep count stays zero
without the scrubber build.

12  Resets
==========

12.1  Block reset
-----------------

The block reset clears the control state of all units. The registers take
their reset values, the record queues and counters are emptied, the token
buckets are full, the cache valid bits and fill slots are cleared, and each
pair enters RESET for 16 cycles and then RUN. Array contents are not cleared,
because each array read is qualified by a valid bit or a commit. AXI4
transactions in progress are abandoned, which is why the L2 must be reset with
the block.

12.2  Pair reset
----------------

A pair reset is a synchronous clear of one pair's control state, applied only
after the pair has been fenced and its traffic drained. It clears the cache
valid bits, replacement state and fill slots, the store buffer, the comparator
and its delay lines, the commit queue, the replay slot, the retry count, and
the pair's token bucket (to full), wait count and demotion. The pair is
unproven again after it (section 7.3). It does not touch the shared units, the
registers, the record queue, the counters or another pair. Its sources are the
software pair reset and the mismatch sequence of the base build. It is applied
only on the step from DRAIN to RESET. *(rollback build)* It also starts the
initialisation of the golden file (section 6.6). Because the drain comes
first, no AXI4 response for the pair can arrive after the clear.

12.3  Outputs during reset
--------------------------

No port accepts a transfer while the logic behind it is in reset. The table
below gives the outputs while the block is in reset, and for the core ports
also while the pair is not in RUN.

========================================  ======================================================
Output                                    Value
========================================  ======================================================
``dcls_core_o[p][r].rst_n``               0
``fetch_ready``, ``data_ready``           0
``fetch_rsp``, ``load_rsp``               valid 0
``restore``                               valid 0 in the base build, valid only in RESTORE
                                          in the rollback build, every field 0 when not valid
``irq_defer``                             0 in the base build, see section 5.4 in the
                                          rollback build
``dcls_trace_o[p]``                       valid 0 (block reset only)
``axi_ar_o``, ``axi_aw_o``, ``axi_w_o``   valid 0 (block reset only)
``axi_r_ready_o``, ``axi_b_ready_o``      0 (block reset only)
``apb_pready_o``, ``apb_pslverr_o``       0 (block reset only)
``apb_prdata_o``                          0 (block reset only)
``irq_error_o``, ``irq_fatal_o``          0 (block reset only)
========================================  ======================================================

12.4  First cycle after a reset
-------------------------------

In the first cycle after the block leaves reset, an APB4 access completes
without wait states and reads the reset values, and RREADY and BREADY are
high. PREADY, RREADY and BREADY are driven directly from a flop that copies
the last stage of the reset synchronizer. In the first cycle of RUN after a block or pair reset, the main core's
``rst_n``, ``fetch_ready`` and ``data_ready`` are high, and a fetch or store
presented in that cycle is accepted. The cache is empty then, and the first
fetch misses. The same holds for the first cycle of RUN after a rollback, when
the cache keeps the lines it held. *(rollback build)* The first RUN cycle
after a reset follows the restore of the reset state, with the timing of
section 6.5.1. After a pair reset ``PAIR_STATUS`` shows RUN, a full bucket and
no demotion, and the pair's records and counters are unchanged.

Inside the block, the AXI4 master takes a read or a store from the second
cycle after the block reset. No pair can offer one earlier, because every
pair spends its first 16 cycles in RESET.

13  Meeting Points
==================

The table below gives the outcome wherever two requests can meet on one
address or resource, or states that their order is free.

================================================  ==================================================================
Meeting                                           Outcome
================================================  ==================================================================
fill row or tag write and a fetch read            the write wins, ``fetch_ready`` is low in that cycle
a fetch and a line still filling                  the fetch that started the fill gets its word forwarded, a fetch
                                                  that finds the line filling waits and is looked up again
a fetch and a failed fill of its line             see section 4.5
a demand fetch and a prefetch of its line         see section 4.2
a data error and a fill slot claiming the way     no refetch at once, see section 4.4
a next-line probe and a tag parity error          set invalidated, probe dropped, see 4.3
tag parity error in one way while another hits    the hit is discarded, the set invalidated, the fetch refetched
two misses to one line                            one fill, the second fetch waits for it
store and fetch on one address                    no coherence, the fetch can return the old word until the line
                                                  is refilled after a pair reset
store and a device load of one pair               the load waits for the write response of every older store
accesses of different pairs on one address        order at the L2 is free
R beats of several IDs                            interleave freely, routed by ID
writes of several pairs                           round-robin, order between pairs free, order within a pair kept
forced scrubber read and fetch read, one set      the scrubber wins, ``fetch_ready`` low *(scrubber build)*
unforced scrubber read and fetch read             the scrubber waits for an idle cycle *(scrubber build)*
forced scrubber read and fill row write           the scrubber wins, the row write waits one cycle
                                                  *(scrubber build)*
fill or invalidation after a scrubber read        that way is skipped by the scrubber *(scrubber build)*
commit and scrubber write-back, one golden word   the commit wins, the write-back is cancelled *(full build)*
two or more events of one pair in one cycle       pushed in source order as space allows
a pop acting with an event of its pair            the pop first, then the push
``CLR_COUNTERS`` acting with an event             the clear first, then the event is counted
mismatch latch and a fill or device load request  the request is withdrawn in the latch cycle, no read is granted
mismatch and overdraw in one cycle                the pair ends in FENCED, ``EVT_MISMATCH`` in the next cycle and
                                                  ``EVT_TOKEN_FENCE`` one cycle later
overdraw while draining after a mismatch          the drain ends in FENCED, ``EVT_TOKEN_FENCE`` for the first
                                                  overdraw only, also when it comes from the error beat that ends
                                                  the last fill
software pair reset and a mismatch or overdraw    the pair ends in RESET and then RUN, ``EVT_MISMATCH`` is raised for
in one cycle                                      a mismatch and ``EVT_TOKEN_FENCE`` for an overdraw, one cycle
                                                  after ``EVT_MISMATCH`` when both are raised
software pair reset during DRAIN or RESET         see section 6.2
software pair reset and overdraw in one DRAIN     the pair ends in RESET and then RUN whatever their order,
                                                  ``EVT_TOKEN_FENCE`` for the first overdraw
token take and refill in one cycle                see section 7.2
a second mismatch during DRAIN or RESTORE         ignored, the comparator is off
fence and a fill slot waiting for its grant       the slot is freed, its way stays invalid
fence and a read request in the same cycle        no grant, no read is requested in the fence cycle or after it
fence and a granted fill or issued device load    the read completes during DRAIN, its data is not delivered, a
                                                  device load error still raises ``EVT_LOAD_ERROR``
fence and a device load waiting for a store       the load is dropped when it reaches the head of the store buffer,
                                                  verified stores before and behind it are written
double-bit golden word and the step into HELD     ``EVT_GOLDEN_DOUBLE`` in the first HELD cycle, ``EVT_HELD`` one
                                                  cycle later *(rollback build)*
software pair reset in RESTORE                    the stream is cut, fence, drain, RESET and the restore of the
                                                  reset state *(rollback build)*
mismatch after the K-th clean commit              the retry count is zero when the drain ends, and a usable golden
                                                  state gives RESTORE *(rollback build)*
restarted device load and the armed replay slot   answered from the slot or diverging, see section 5.4
                                                  *(rollback build)*
commit at the slot's PC before the slot answered  fence, drain, HELD, the slot stays occupied *(rollback build)*
================================================  ==================================================================

14  Targets
===========

The targets below are the requirements' figures. Each is measured by the
test or the make target named. The L2 model answers with its 20-cycle latency
(AR handshake to first R beat) and without backpressure or gaps in these
measurements.

=====================================  ==========================  ==========================================  ============================
Target                                 Requirement                 Measured as                                 Test
=====================================  ==========================  ==========================================  ============================
hit latency                            3 cycles, one fetch per     accept to response on hits, back-to-back    ``icache_latency``,
                                       cycle                       fetches                                     ``top_target_hit_latency``
corrected instruction after a          within 32 cycles            accept of the fetch that hits the flipped   ``top_target_corrected_32``
single-bit data error on a hit in                                  word to its response, one pair running
an idle system
mismatch to restart                    within 120 cycles           main output t to the shadow core's          ``top_target_restart_120``
*(rollback build)*                                                 ``rst_n`` rising, less DRAIN cycles with    (rollback build)
                                                                   an AXI read or store outstanding
victim throughput in the pair 0        at least 90% of quiet       instructions retired per cycle by pairs 1   ``top_target_storm``
error storm                                                        to 3 over a fixed window, against the same
                                                                   run with pair 0's fills answered OKAY
victim fill latency in the storm       every fill within 48        request cycle of the fill (section 4.2)     ``top_target_storm``,
                                       cycles                      to the cycle after its last R beat          ``top_r6_storm``
grant bound                            four fills                  grants to others while a pair waits         ``arbiter_r7``,
                                                                   (section 7.1), at most three                ``arbiter_random``,
                                                                                                               ``arbiter_healthy_after_clear``,
                                                                                                               ``arbiter.sby``
sweep time *(scrubber build)*          256 x (N + 1) + 81 plus     start to end of a sweep with the fetch      ``top_scrub_sweep_busy``
                                       pipeline depth              port busy, fills in flight and N = 1        (scrubber build)
clock                                  575 MHz, no negative setup  setup slack in synthesis at the slow        ``make synth``, ``make pnr``
                                       or hold slack at the slow   corner, and setup and hold slack after
                                       and fast corners            routing at the slow and fast corners
=====================================  ==========================  ==========================================  ============================

For the restart target, a read of the pair is outstanding from the first
cycle of its ARVALID to the cycle before its last R beat. A store is
outstanding from the compare that verifies it to the cycle before its B
response, because a verified store that waits for AW or W behind the writes
of other pairs is part of the AXI drain, like an outstanding read. A DRAIN
cycle in which the pair has any such read or store is left out of the figure.
The target applies also under the random backpressure of the program tests,
where ``top_target_restart_120_busy`` measures it.

In the storm, every fill read of pair 0 is answered with SLVERR on its first
beat, and pairs 1 to 3 run a loop larger than the cache. The tests take the
request cycle from the pair's read request to the fill arbiter
(``pair_arb_rd_req``). The test plan gives the status of each test. Note that a
fill's line can hit only from the second cycle after its last R beat (section
4.2), one cycle later than the end point of the fill latency above.

15  Protocol Models
===================

The replay and ordering rules of sections 5 and 6 were model-checked with two
Murphi models before the RTL was written. Both are run by ``make model``,
outside CI, with the rollback build's rules.

15.1  Models and runs
---------------------

The table below lists the models with their size and result.

=================  ===========  ===============================================  ======  ========  =======
Model              Level        Contents                                         States  Time      Result
=================  ===========  ===============================================  ======  ========  =======
``message.m``      message      main and shadow core running a store, a device   871     < 0.1 s   no error
                                load and a register write, replayed after
                                restore, comparator with latch, store buffer of
                                two entries, replay slot, AXI reads and writes
                                with responses, pair controller with fence,
                                drain and restore, two faults on any message
``pipeline.m``     cycle        the same core pair running three stores, a       1695    < 0.5 s   no error
                                two-record instruction and two device loads,
                                two-cycle delay lines, compare with latch,
                                store buffer of two entries with its full
                                stall, commit queue of two entries, golden
                                write at the commit queue output, restore of
                                two golden words to both cores, replay slot,
                                device load issue, two faults
=================  ===========  ===============================================  ======  ========  =======

Both models check that no unverified store is written, that each verified
store is written once, that no device load is read twice, that
commits and the verified retire stream follow program order, that the state
restored equals the state after the last committed instruction, and that
every run can end (no deadlock). A fault in the message model corrupts a
core output, fails a fetch, or turns a read or write response into an error.
A fault in the cycle model corrupts the shadow core's output in one cycle.
Each model also asserts that no component receives a message or input that
its state does not expect. It also covers the cases that the rules address,
and a model that no longer reaches them fails.

The run also switches each review fix off in turn and requires a
counterexample. The table below lists them.

=============  =====================  =======================================================
Model          Fix switched off       Counterexample
=============  =====================  =======================================================
message        mismatch latch (R1)    a clean compare after a mismatch commits a younger
                                      instruction first
message        drop unissued loads    a fetch-channel mismatch while a verified device load
               at the fence (R2)      waits for a store's write response, and the drain
                                      never ends
message        status in the replay   a load that returned SLVERR is replayed as OKAY and
               slot (R3)              commits a different value
message        HELD on a commit at    a fetch error at the load's PC after a rollback commits
               the slot PC (S4)       a trap record, frees the slot, and the handler's return
                                      reads the device again
cycle          slot PC from the       the slot records the PC before the load's (no fault
               compare point          needed)
cycle          store with its final   a store waiting for a full buffer is committed through
               record (S1)            its record, dropped at the fence, and never written
cycle          drop unissued loads    as in the message model
               at the fence (R2)
=============  =====================  =======================================================

15.2  What the models leave out
-------------------------------

The models are reduced to keep each run well under the five-minute limit.
They leave out the instruction cache, fills and the fill arbiter, the token
buckets, the scrubber, golden-file ECC errors, the retry window K, interrupts
(only fetch errors trap), the base build's restart, and the software pair
reset. The message model uses a retry limit of one, so that a second mismatch
reaches HELD, and bounds the main core's lead over the shadow core to two
outputs. The cycle model compares the data and retire channels only, uses
buffers of two entries instead of eight and four, and at most two records per
instruction. Its golden state is the PC and one register (r1, written by
committed loads), and its restore sends these two words, one per cycle,
instead of 81. A core in reset keeps its state except for the words it
receives, and the model checks the state of each core as it leaves reset.

15.3  Findings
--------------

The models reproduced each review fix that they cover and found three more
rules, which this specification now states:

1. The replay slot takes its PC, and is freed, at the compare of the final
   record, not at the commit queue's output (section 5.4).
2. A younger store cannot pass an older device load on the bus, because the
   core presents the store only after the load has retired (section 3.3). The
   store buffer therefore needs no rule for that order.
3. Comparison restarts cleanly only when both cores have been in reset for at
   least three cycles, which the 16-cycle reset and the 81-word restore both
   exceed (section 6.3).
