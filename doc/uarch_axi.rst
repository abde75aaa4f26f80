AXI manager microarchitecture
=============================

The AXI manager (``cz_axi_mst``) joins four memory streams onto one AXI4
manager port. Each stream uses its own static ID (TILE 0, META 1, CLEAR 2,
QUERY 3), so AXI keeps the order of read data and write responses within a
stream and we never reorder anything. Every AXI output and every stream output
comes from a register, and no stream input reaches an output through logic.

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``cz_axi_mst``
     - read and write sides, shared error port, idle
   * - ``cz_axi_rd``
     - read queues, read guard, AR arbiter and queue, R buffer and routing, burst address rings, read errors
   * - ``cz_axi_wr``
     - write queues, write guard, open burst (coalescing), AW queue, W sequencing, B routing, stream responses, write errors
   * - ``cz_axi_wtab``
     - table of the 32 write bursts from open to response
   * - ``cz_axi_req_q``
     - two-entry queue whose entries are visible to the guards
   * - ``cz_axi_pkg``
     - line ranges and their overlap test

Read path
---------

Every stream has a two-entry request queue with a registered ready. The queue
head is compared against the write table and against every queued write
request of every stream. Streams whose head has no overlap are eligible, and a
round-robin arbiter moves one of them per clock into a two-entry AR queue,
provided fewer than 64 read bursts are counted. The count rises when a read
enters the AR queue and falls when the last beat of its burst leaves the R
buffer, so it bounds the bursts outstanding on AXI.

R beats pass a two-entry buffer and go to the stream named by RID. Beats of
different IDs may interleave on AXI and are accepted in any mix. A stream that
holds its ready low stalls the buffer for every stream, so units should take
read data at full rate as their contract asks.

Each stream keeps the start addresses of its outstanding bursts in a ring of
64 entries, written at issue and read only when a burst fails. The four rings
share two ``cz_ram_1r1w`` of 128x64, two streams to a RAM, because at most one
burst is issued and one read back per clock. The upper 29 bits of a row are
unused, and the shape matches the register-file macro. The error pulse for a read therefore leaves one clock after the last
beat of the failed burst.

Write path
----------

Write requests also wait in two-entry queues. The write guard compares each
head with the table entries of other streams and with the reads in the AR
queue. One burst is open at a time. Each clock the head of the open burst's
stream is merged when it has no overlap, starts at the next beat of the open
burst in the same 4 KiB page and keeps the burst at 16 beats or fewer. When
nothing merges, the open burst is closed, and a new burst can be opened from
any eligible stream in the same clock. A burst is closed at once when its
stream has no request ready, so merging only happens for back-to-back
requests and a slow stream never waits for a merge partner.

Closing a burst pushes its AW into a two-entry queue, its stream and length
into the W sequence queue, and its table slot and request count into the
per-stream response queue. W beats are taken from the stream at the head of
the W sequence, with WLAST set from a beat counter, so a stream's own ``last``
flags of merged requests are dropped. W follows AW order with no idle clock
between bursts and can run ahead of the AW handshake, which AXI4 allows.

A B response frees the table slot and loads the stream's response counter with
the number of requests merged into the burst. The counter returns one response
per clock, each with the burst's error.

Hazard guard
------------

Lines are 64 bytes. A range holds the 4 KiB page, the first beat and the last
line of a burst. Two ranges overlap when the pages match and the line
intervals intersect, which is a 28-bit equality and two 6-bit compares, since
no burst crosses a page.

The write table holds a burst from the clock it opens until its B response.
The guards follow three rules:

* A read waits while any table entry or any queued write request overlaps it.
* A write waits while a table entry of another stream overlaps it.
* A write waits while a read that passed its guard but has not yet been taken
  on AR overlaps it.

The second rule alone keeps same-ID writes in AXI order. The third rule and
the queued-write compare in the first rule make the guard hold at the AXI
port itself, so no AR handshake ever happens while an overlapping write is
outstanding on AXI, even with AR backpressure. A queued write of another
stream blocks a read that arrived after it, which is more than the contract
needs but costs little.

A write never waits for an outstanding read to the same line. The contract
does not ask for it, and the units never write a line while their own read of
it is in flight.

Errors
------

A failed read burst reports the first non-OKAY response among its beats and
its start address, once, at the last beat. A failed write burst reports the
B response and the start address of the coalesced burst, so one error covers
every request merged into it, and every one of those requests gets its
response with ``err`` set. When a read error and a write error meet, the read
error goes first and the write error one clock later.

Timing
------

The guards are the widest logic. Each read head is compared with 40 ranges
and each write head with 34, and the arbiter follows in the same clock. The
compare is an equality and two small compares, so the path is about the depth
of one 32-bit add. The first-free search over 32 table slots runs in parallel.

Verification
------------

``tb_cz_axi_mst`` drives four random streams against an AXI memory with random
latency per burst, random backpressure on every channel, interleaved R beats
of different IDs and injected SLVERR and DECERR. It checks that every AW is
exactly the next contiguous requests of its stream, WLAST and strobes, the
data of every read beat against the write history, the responses and their
error bits, every error pulse, the beat strobes, both guard rules at the AXI
port, and the outstanding limits. The last run gave the results below.

.. list-table::
   :header-rows: 1

   * - Measure
     - Result
   * - Phases
     - random, slow AR, deep (latency 300 to 400), rate
   * - Read bursts and beats checked
     - 2,928 bursts, 28,096 beats
   * - Write requests and AW bursts
     - 14,332 requests, 6,074 bursts, 1,736 coalesced
   * - Error responses reported
     - 169 read, 135 write
   * - Most outstanding
     - 64 reads, 32 writes
   * - R and W beats per clock without backpressure
     - 1.000 and 1.000 over 6,000 clocks
