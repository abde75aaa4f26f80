Cangzhou-HiZ interface specification
====================================

Cangzhou-HiZ owns the depth-stencil surface of a GPU. It takes tiles and sample
packets from the rasterizer, discards hidden tiles by hierarchical Z (HiZ),
tests and updates 32 depth and stencil samples per clock, and keeps the surface
in DRAM behind one AXI4 manager port. Software drives it with commands pushed
over APB. This document fixes everything that can be seen at the ports and in
memory. Internal structure is described in the microarchitecture notes.

The block has one clock, ``clk_i``, which also clocks the APB and AXI ports,
and one active-low asynchronous reset, ``rst_ni``. The only asynchronous input
is ``qreq_ni``.

Units of work
-------------

We use four units of work, and every MSAA mode uses the same ones. A surface has
``m`` samples per pixel, with ``m`` equal to 1, 2 or 4.

- A *tile* is 8x8 pixels of one layer with all their samples.
- A *block* is sample plane ``s`` of a tile, that is sample ``s`` of its 64
  pixels. A tile has ``m`` blocks.
- A *packet* is 32 samples of one tile that share a packet slot.
- A *quad* is 2x2 pixels with all their samples.

Tile pixel coordinates ``(x, y)`` run from 0 to 7 inside the tile. The packet
slots cover the tile as follows.

==== ========= ============= ======================================
MSAA Slots     Packet shape  Pixels of slot ``p``
==== ========= ============= ======================================
1x   2         8x4 pixels    ``x = 0..7``, ``y = 4p .. 4p+3``
2x   4         8x2 pixels    ``x = 0..7``, ``y = 2p .. 2p+1``
4x   8         4x2 pixels    ``x = 4(p mod 2) .. +3``, ``y = 2(p div 2) .. +1``
==== ========= ============= ======================================

Inside a packet, with packet-local pixel coordinates ``(px, py)``, quads are
numbered ``q`` as follows: at 4x ``q = px div 2`` (2 quads), at 2x
``q = px div 2`` (4 quads), at 1x ``q = 4 (py div 2) + px div 2`` (8 quads).
Sample ``s`` of pixel ``(px, py)`` is packet lane

``i = 4 m q + m (2 (py mod 2) + (px mod 2)) + s``

so the samples of one quad occupy ``4m`` consecutive lanes starting at
``4 m q``. Lane ``i`` is bit ``i`` of every coverage and pass mask and element
``i`` of every depth array.

The sample positions inside a pixel are the standard ones of the API. They
matter only to the rasterizer and are not seen by the block.

Ports
-----

Every streaming port uses valid and ready. A transfer happens in a cycle where
both are high. A sender never waits for ready before raising valid, and holds
valid and the payload stable until the transfer. The block checks this on its
inputs with assertions and guarantees it on its outputs. Types are the packed
structs of package ``cz_pkg``.

.. list-table:: Ports of ``cz_top``
   :header-rows: 1

   * - Group
     - Signals
     - Direction
     - Notes
   * - Clock and reset
     - ``clk_i``, ``rst_ni``
     - in
     - ``rst_ni`` is asserted asynchronously and released synchronously inside the block
   * - APB4 completer
     - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``, ``apb_paddr_i[11:0]``,
       ``apb_pwdata_i[31:0]``, ``apb_pstrb_i[3:0]``, ``apb_pprot_i[2:0]``,
       ``apb_pready_o``, ``apb_prdata_o[31:0]``, ``apb_pslverr_o``
     - in/out
     - Registers and the command push register
   * - Interrupt
     - ``irq_o``
     - out
     - Level, ``OR`` of ``IRQ_STATUS AND IRQ_ENABLE``
   * - AXI4 manager
     - ``axi_ar_*``, ``axi_r_*``, ``axi_aw_*``, ``axi_w_*``, ``axi_b_*``
       (``axi_ax_t``, ``axi_r_t``, ``axi_w_t``, ``axi_b_t``)
     - out/in
     - 256-bit data, 40-bit address, 4-bit ID
   * - Tile
     - ``tile_valid_i``, ``tile_ready_o``, ``tile_i`` (``tile_t``)
     - in
     - Tiles and end-of-draw beats from the rasterizer
   * - HiZ answer
     - ``hiz_valid_o``, ``hiz_ready_i``, ``hiz_o`` (``hiz_out_t``)
     - out
     - One answer per tile, in tile order
   * - Packet
     - ``pkt_valid_i``, ``pkt_ready_o``, ``pkt_i`` (``packet_t``)
     - in
     - Sample packets of tiles not rejected
   * - Result
     - ``res_valid_o``, ``res_ready_i``, ``res_o`` (``result_t``)
     - out
     - Pass masks
   * - Shader request
     - ``sh_req_valid_o``, ``sh_req_ready_i``, ``sh_req_o`` (``shader_req_t``)
     - out
     - Late-Z quads toward the shader
   * - Shader return
     - ``sh_ret_valid_i``, ``sh_ret_ready_o``, ``sh_ret_i`` (``shader_ret_t``)
     - in
     - Shaded quads back from the shader
   * - Q-channel
     - ``qreq_ni``, ``qaccept_no``, ``qdeny_o``, ``qactive_o``
     - in/out
     - AMBA low-power interface, ``qreq_ni`` asynchronous

Tile port
~~~~~~~~~

A tile beat describes one primitive over one tile.

.. list-table:: ``tile_t``
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``draw_id``
     - 8
     - Draw the primitive belongs to
   * - ``end_of_draw``
     - 1
     - End-of-draw beat. Only ``draw_id`` is meaningful
   * - ``layer``
     - 8
     - Layer of the surface
   * - ``tile_x``, ``tile_y``
     - 9 each
     - Tile column and row
   * - ``back_facing``
     - 1
     - Selects the back stencil state
   * - ``range_unusable``
     - 1
     - ``zmin`` and ``zmax`` carry no information
   * - ``zmin``, ``zmax``
     - 32 each
     - Depth range of the primitive over the tile, in the surface format, before clamping
   * - ``full_cover``
     - 4
     - Bit ``s`` is set when the primitive covers sample ``s`` of all 64 pixels. Bits ``s >= m`` are zero

The rasterizer must keep these rules.

- Every draw sends its tiles and then exactly one end-of-draw beat, even a draw
  with no tiles. A tile of a draw is sent only after the DRAW_BEGIN of that
  draw has been pushed. The block holds a tile at the port (``tile_ready_o``
  low) until that DRAW_BEGIN has executed.
- Tiles lie inside the surface and ``layer`` is below the surface's layer count.
- Unless ``range_unusable`` is set, every sample depth of the tile's packets
  lies in ``[zmin, zmax]`` in the order defined under `Depth values`_.
- A draw's id is not reused until its end-of-draw beat has been sent.

HiZ answer port
~~~~~~~~~~~~~~~

The block answers REJECT, ACCEPT or FINE (``hiz_ans_e``) for every tile beat,
in tile order, and gives no answer for an end-of-draw beat. ``hiz_out_t``
echoes the draw id, layer and tile coordinates of the tile. The consumer must
take answers without waiting for any later transfer of the block.

Packet port
~~~~~~~~~~~

.. list-table:: ``packet_t``
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``pkt_slot``
     - 3
     - Packet slot, below the slot count of the MSAA mode
   * - ``coverage``
     - 32
     - Covered lanes
   * - ``depth``
     - 32 x 32
     - Lane ``i`` in bits ``[32i+31:32i]``, surface format
   * - ``tag``
     - 16
     - Opaque, returned with the result
   * - ``last``
     - 1
     - Last packet of the tile

The rasterizer sends packets only for tiles whose answer is not REJECT, in tile
order, and every such tile has at least one packet, the last one flagged
``last``. A tile's packets use distinct packet slots in any order. The packet
channel never waits on the tile channel or on answers of later tiles, but the
rasterizer may hold a tile's packets until its answer arrives. A packet with
zero coverage is legal and gets a result with an empty pass mask.

Result port
~~~~~~~~~~~

A packet is tested either early, as a whole, or late, quad by quad after the
shader. Packets of a draw with late Z or depth export are always tested late.
A packet of any other draw is tested early unless a quad of its packet slot
has a late quad outstanding, in which case it is *converted* and tested late
(see `Ordering and conflicts`_). Conversion is seen only in the results.

- An early packet gets one result with ``is_quad`` clear. ``result_t``
  carries the packet's ``tag`` and ``pass_mask``, the lanes that are covered
  and pass the bounds, stencil and depth tests.
- A late packet gets one result for each quad that has a covered lane, with
  ``is_quad`` set and ``quad_index`` naming the quad in its packet. Only the
  quad's own lanes can be set in its mask.
- A packet with no covered lane is never split. It gets one result with
  ``is_quad`` clear and an empty mask, whether it is late, converted or early.

Results of early packets leave in packet order, and results of two quads at
one quad position leave in primitive order. Any other order is free, so an
early result may leave before the result of an earlier late quad on other
samples. For a packet of a draw without late Z or depth export the union of
its results is the same whether it was converted or not. The consumer must
take results without waiting for any later transfer of the block.

Shader ports
~~~~~~~~~~~~

Every quad of a late packet that has a covered lane is sent to the shader as
one request. ``shader_req_t`` carries these fields.

.. list-table:: ``shader_req_t``
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``sb_tag``
     - 8
     - Scoreboard tag, unique among the quads the shader holds
   * - ``pkt_tag``, ``quad_index``
     - 16, 3
     - Tag of the packet and the quad's number in it
   * - ``draw_id``, ``layer``
     - 8, 8
     - Draw and layer of the tile
   * - ``quad_x``, ``quad_y``
     - 11 each
     - Quad position, surface pixel coordinates divided by two
   * - ``coverage``
     - 16
     - Covered samples of the quad. Bit ``j`` is packet lane ``4mq + j``, and
       bits ``j >= 4m`` are zero
   * - ``depth``
     - 16 x 32
     - Element ``j`` is the canonical depth of packet lane ``4mq + j`` in the
       surface format, zero where ``j >= 4m``

The shader takes requests and returns every quad exactly once, in any order
and after any delay, independent of the block's other ports. A return carries
the request's ``sb_tag``, the coverage after discard and alpha-to-coverage,
and 16 depths.

- Coverage bits of the return that were clear in the request are ignored, so
  the shader can only remove samples. For a draw without late Z the shader
  must return the request's coverage.
- For a draw that exports depth the depths are float32 values, converted as
  given under `Depth values`_. For any other draw the shader must return the
  depths of the request.

The block takes a return in every cycle in which it is out of reset, because
each of the 256 scoreboard tags has its own place in the return buffer, so
``sh_ret_ready_o`` is high except during reset (see `Reset`_). A return with a tag the shader
does not hold is a protocol error. The shader must be reset together with the
block: quads sent before a reset are never returned after it.

AXI4 manager port
~~~~~~~~~~~~~~~~~

Every transaction is an INCR burst of 32-byte beats (AxSIZE 5) at a 32-byte
aligned address that never crosses a 4 KiB boundary, with AxLEN at most 15,
AxCACHE ``0011``, AxPROT ``000``, AxLOCK 0 and AxQOS 0. All write strobes of a
beat are set except on the partial last metadata line of a surface, on
query results, and on tile write-back bursts that span several blocks of a
row. In such a burst the beats of a block whose state holds fewer chunks
than the row's index carry no strobes. The ID names the traffic stream, so each stream sees its
responses in order.

========= ======== =================================================
ID        Stream   Traffic
========= ======== =================================================
0         TILE     Tile fills and write-backs, depth and stencil
1         META     Metadata line fills and write-backs
2         CLEAR    Clear, decompress and resolve reads and writes
3         QUERY    Query result writes
========= ======== =================================================

The block has at most 64 read bursts and 32 write bursts outstanding. It takes
read beats of different IDs interleaved. It never issues a read to a 64-byte
line while a write to that line is outstanding, and never issues a write to a
line while a write to it on another ID is outstanding. Data reaching memory is
therefore always read back in issue order.

Q-channel
~~~~~~~~~

The Q-channel follows the AMBA low-power interface. ``qreq_ni`` is
synchronized by two flops, so the block sees each edge two or three cycles
after it. The rules of the handshake, the deny rule and the drain are given
under `Power and quiescence`_.

Registers
---------

The APB completer has no wait states once the block is out of reset
(``apb_pready_o`` is low while the block is in reset, so an access started then
completes after reset). PSTRB and PPROT are ignored and a write writes the
whole register. An access to an undefined offset, or a write to a read-only
register, completes with PSLVERR and has no effect. A read of a write-only
register returns zero without error. Offsets are in bytes.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ID
     - RO
     - 0x435A4801
     - Block identifier
   * - 0x004
     - STATUS
     - RO
     - 0x0000000A
     - [0] busy (block not idle), [1] command FIFO empty, [2] command FIFO full,
       [3] stopped (from the start of a quiescence drain until exit), [4] surface
       set, [15:8] contexts in use (bit per context). The reset value is read
       until ``qaccept_no`` rises and does not depend on ``qreq_ni``
   * - 0x010
     - CMD_PUSH
     - WO
     - n/a
     - Pushes one command word. When the FIFO is full the word is dropped, the
       write gets PSLVERR and a CERR_OVERFLOW command error is recorded
   * - 0x014
     - CMD_SPACE
     - RO
     - 64
     - Free FIFO words
   * - 0x020
     - IRQ_STATUS
     - RW1C
     - 0
     - [0] fence, [1] AXI error, [2] command error, [3] query done
   * - 0x024
     - IRQ_ENABLE
     - RW
     - 0
     - Same bits
   * - 0x028
     - FENCE
     - RO
     - 0
     - Value of the last completed FLUSH
   * - 0x030
     - CMD_ERR_INFO
     - RO
     - 0
     - First command error since IRQ_STATUS[2] was last cleared: [7:0] opcode,
       [11:8] code (``cmd_err_e``), [31] valid. Clearing IRQ_STATUS[2] clears it
   * - 0x034
     - CMD_ERR_COUNT
     - RO
     - 0
     - Command errors since reset, wraps
   * - 0x040
     - AXI_ERR_INFO
     - RO
     - 0
     - First AXI error since IRQ_STATUS[1] was last cleared: [3:0] stream,
       [4] write, [6:5] response, [31] valid. Clearing IRQ_STATUS[1] clears it and the address
   * - 0x044
     - AXI_ERR_ADDR_LO
     - RO
     - 0
     - Burst address [31:0] of that error
   * - 0x048
     - AXI_ERR_ADDR_HI
     - RO
     - 0
     - [7:0] burst address [39:32]
   * - 0x04C
     - AXI_ERR_COUNT
     - RO
     - 0
     - Failed bursts since reset, wraps
   * - 0x050
     - QUERY_DONE
     - RO
     - 0
     - Bit per query slot, set when its result is written, cleared by QUERY_BEGIN of the slot
   * - 0x060
     - PWR_STATUS
     - RO
     - 0
     - Clock and chip enables in the cycle of the read: [7:0] tile-cache bank
       ``b`` chip enable (depth or stencil macro), [8] command front end (not
       counting the register access itself), [9] metadata cache, [10] HiZ
       tester, [11] tile cache, [12] packet path (join, scoreboard and export
       stage), [13] depth-stencil datapath,
       [14] clear and resolve engine, [15] AXI manager
   * - 0x100 + 4i
     - PERF[i]
     - RO
     - 0
     - Performance counter ``i`` (``perf_idx_e``), 32 bits, wraps. Byte counters add 32 per beat.
       PERF_QUADS_LATE counts the results with ``is_quad`` set
   * - 0x1FC
     - PERF_CLEAR
     - WO
     - n/a
     - Any write clears every performance counter

A write to IRQ_STATUS clears the bits written with 1 at the end of its access
phase.
An event that sets a bit in that same cycle wins, so the bit reads 1 afterwards.
For an AXI or command error the info registers then hold that error as the
first since the clear, and its counter counts it.

A PERF_CLEAR zeroes every counter at the end of its access phase. A counter
adds an event one cycle after the event, so an event in the cycle before the
access phase is dropped with the old value, and an event in the access phase or
later is counted. PERF_TILES_IN, PERF_PACKETS and PERF_STALL_CYCLES count at
the tile and packet ports. The other counters count these events.

- A byte counter counts a read beat when it leaves the AXI manager's two-beat
  read buffer toward its stream. That is one cycle after its R handshake, or
  later while a stream is slow to take the beats (a tile fill waits for the
  tile-cache banks), with no fixed bound.
- A byte counter counts a write beat when its stream hands it to the AXI
  manager's two-beat write buffer. That is one cycle before its W handshake,
  or earlier while ``axi_w_ready_i`` is low, without bound.
- Each buffer holds two beats, so at most two read beats have passed R and
  are not yet counted, and at most two write beats are counted and have not
  yet passed W.
- PERF_TILES_REJECT, PERF_TILES_ACCEPT and PERF_TILES_FINE count a tile in the
  cycle after its answer is queued for the HiZ answer port. The answer is
  transferred in that cycle, or later while ``hiz_ready_i`` holds answers back.
- PERF_SAMPLES_TEST, PERF_SAMPLES_PASS and PERF_QUADS_LATE count a result in
  the cycle after it is queued for the result port. The result is transferred
  in that cycle, or later while ``res_ready_i`` holds results back.
- PERF_BUSY_CYCLES counts the cycles in which STATUS[0] is set.

A C header with these offsets and fields is in ``include/cz_regs.h``.

Commands
--------

Software pushes commands word by word through CMD_PUSH into a 64-word FIFO. The
header word holds the opcode in bits [31:24] and fields in [23:0]. A command
executes when all its words are in the FIFO, and commands execute in FIFO
order. Reserved bits must be zero. Depth values are in the surface format, a
D24 value's bits [31:24] are ignored, and every depth value is canonicalized
(see `Depth values`_) before use.

A push finds the FIFO full when it holds 64 words at the start of the access
phase. The push is then refused as an overflow even when a word leaves the FIFO
in that cycle.

.. list-table:: Command encoding
   :header-rows: 1

   * - Command
     - Opcode
     - Words
     - Fields
   * - NOP
     - 0x00
     - 1
     - [23:0] reserved
   * - SET_DEPTH_SURFACE
     - 0x01
     - 7
     - w0: [7:0] layers minus one, [9:8] MSAA as log2 of ``m``, [10] format
       (0 D24, 1 D32F), [23:11] reserved. w1: depth base address bits [39:12]
       in [27:0], [31:28] reserved. w2: stencil base, same layout. w3:
       metadata base, same layout. w4: [12:0] width, [15:13] reserved,
       [28:16] height, [31:29] reserved. w5: depth clear value. w6: [7:0]
       stencil clear value, [31:8] reserved
   * - CLEAR_DEPTH
     - 0x02
     - 2
     - w0: [0] clear depth, [1] clear stencil, [7:2] reserved, [15:8] stencil
       value, [23:16] reserved. w1: depth value
   * - SET_DEPTH_STATE
     - 0x03
     - 9
     - w0: [2:0] depth function (``cmp_e``), [3] depth write, [4] depth bounds
       test, [5] depth clamp, [6] stencil test, [23:7] reserved. w1 bounds
       minimum, w2 bounds maximum, w3 clamp minimum, w4 clamp maximum. w5
       front: [2:0] function, [5:3] fail operation, [8:6] depth-fail
       operation, [11:9] pass operation (``stencil_op_e``), [15:12] reserved,
       [23:16] reference, [31:24] reserved. w6 front: [7:0] read mask, [15:8]
       write mask, [31:16] reserved. w7 and w8: back, same layout
   * - DRAW_BEGIN
     - 0x04
     - 1
     - [7:0] draw id, [8] late Z, [9] depth export, [23:10] reserved
   * - DECOMPRESS
     - 0x05
     - 1
     - [7:0] layer, [23:8] reserved
   * - RESUMMARIZE
     - 0x06
     - 1
     - [7:0] layer, [23:8] reserved
   * - QUERY_BEGIN
     - 0x07
     - 1
     - [2:0] slot, [23:3] reserved
   * - QUERY_END
     - 0x08
     - 2
     - w0: [2:0] slot, [15:3] reserved, [23:16] result address [39:32]. w1:
       result address [31:0]
   * - FLUSH
     - 0x09
     - 2
     - w0: [23:0] reserved. w1: fence value

A malformed command is dropped whole, with all its words. Its opcode and code
go to CMD_ERR_INFO if no earlier error is held there, CMD_ERR_COUNT increments
and IRQ_STATUS[2] is set. An unknown opcode drops only its header word, so the
words after it are decoded as new commands.

Command errors are recorded one at a time, never two in one cycle. A malformed
command is recorded when it is checked, once all its words are in the FIFO and
the command before it has executed. An overflow is recorded in the access phase
of the refused push.

.. list-table:: Command errors
   :header-rows: 1

   * - Code
     - Name
     - Cause
   * - 1
     - CERR_OPCODE
     - Unknown opcode
   * - 2
     - CERR_RESERVED
     - A reserved bit is set in any word of the command
   * - 3
     - CERR_FIELD
     - MSAA field 3, width or height 0 or above 4,096, CLEAR_DEPTH with neither
       plane, DECOMPRESS or RESUMMARIZE layer not below the layer count,
       QUERY_BEGIN of an active slot, QUERY_END of an inactive slot, query
       result address not 8-byte aligned
   * - 4
     - CERR_NO_SURFACE
     - CLEAR_DEPTH, DRAW_BEGIN, DECOMPRESS or RESUMMARIZE before the first
       SET_DEPTH_SURFACE. A FLUSH without a surface only posts its fence
   * - 5
     - CERR_UNSUPPORTED
     - Reserved. No command is refused with it in this release
   * - 6
     - CERR_OVERFLOW
     - A push into a full FIFO. The opcode field reads 0

Command effects
~~~~~~~~~~~~~~~

SET_DEPTH_STATE
    Writes the pending depth-stencil state. It never waits. After reset the
    pending state is LESS with depth write on, bounds, clamp and stencil off,
    bounds and clamp ranges from 0 to the format maximum (0xFFFFFF for D24,
    +infinity for D32F), stencil function ALWAYS, every operation KEEP,
    reference 0, and read and write masks 0xFF.

DRAW_BEGIN
    Copies the pending state into one of eight draw contexts, waiting for a
    context to be free. Tiles of the draw are taken from then on. A context is
    freed when the draw's end-of-draw beat has passed the HiZ test and every
    packet and late quad of the draw has been tested. A state change after
    DRAW_BEGIN never affects that draw. ``late_z`` marks a draw whose shader
    may discard samples or cut coverage, and ``depth_export`` a draw whose
    shader writes depth. Either one sends every packet of the draw through the
    shader.

CLEAR_DEPTH
    Sets every sample of every layer of the cleared planes to the given
    values, which become the surface's clear values. It does not write the
    depth or stencil surfaces. Clearing both planes writes every tile's
    metadata entry directly. Clearing one plane writes back the other plane's
    dirty data first and then rewrites the cleared plane's metadata fields.

DECOMPRESS
    Writes back every dirty tile and metadata line, and then makes every block
    of the layer RAW in memory, decoding every QUARTER and HALF block and
    writing it back RAW, writing the clear value into every CLEARED block and
    the stencil clear value into every tile whose stencil is cleared.
    Afterwards the depth and stencil surfaces of that layer hold the exact
    image, and the layer's metadata entries have every block RAW and the
    stencil-cleared bit clear.

RESUMMARIZE
    Writes back every dirty tile and metadata line, and then sets the bounds of
    every tile of the layer to the exact minimum and maximum of its samples,
    rounded as under `Metadata surface`_. Stored blocks are read and decoded,
    and a CLEARED block counts as the clear value. Block states, the stencil
    flag and both surfaces are left as they are. A tile whose read fails gets
    the bounds 0x000000 to 0xFFFFFF.

QUERY_BEGIN, QUERY_END
    A slot counts the samples that pass every test (bits of the pass masks) in
    draws whose DRAW_BEGIN executes while the slot is active. QUERY_END ends
    the slot's activity. When every such draw has retired, the 64-bit count is
    written little-endian to the result address with one write of 8 bytes, and
    after its response QUERY_DONE bit and IRQ_STATUS[3] are set. A QUERY_BEGIN
    on a slot whose previous result is not yet written waits for it.
    Results are written one at a time, each after the response of the one
    before. When two slots share a result address, memory therefore holds the
    result of the slot whose QUERY_DONE bit was set last.

FLUSH
    Writes back every dirty tile and metadata line, waits for every write
    response, then writes the fence value to FENCE and sets IRQ_STATUS[0].
    FENCE says nothing about query results. The result of a query ended
    before the FLUSH can reach memory after FENCE is written, so software
    waits for the slot's QUERY_DONE bit before it reads the result.

SET_DEPTH_SURFACE
    Flushes and invalidates both caches under the old surface, then switches to
    the new one. The new surface's memory is taken as it stands. Software that
    switches to a surface it has not cleared must have initialized its
    metadata. Its metadata must bracket every tile, with CLEARED blocks at the
    new depth clear value.
    Because the old surface is written back first, a SET_DEPTH_SURFACE that
    repeats the fields and clear values of the current surface, or of a
    surface left earlier whose memory nothing else has written since, finds
    every sample as the earlier draws left it.

CLEAR_DEPTH, DECOMPRESS, RESUMMARIZE, FLUSH and SET_DEPTH_SURFACE wait until
every earlier draw has retired. Commands behind them wait too. DRAW_BEGIN and
SET_DEPTH_STATE do not wait for earlier draws.

Depth values
------------

D24 samples are unsigned 24-bit integers. D32F samples are IEEE 754 binary32.
Every incoming depth (packet lanes, clear value, bounds, clamp range, tile range)
is canonicalized before use: for D24 bits [31:24] are cleared, and for D32F a
negative zero and every NaN become +0.0. The stored buffer therefore never holds
a negative zero or a NaN.

Depths are compared by their *order*, an unsigned 32-bit number. For D24 the
order is the value. For D32F the order of a value with the sign bit clear is the
value with bit 31 set, and of a value with the sign bit set it is the bitwise
inverse. On canonical values this order is the numeric order, with
-infinity and +infinity at the ends. A negative zero never reaches the order,
because it is canonicalized to +0.0 first.

Depths exported by the shader are float32 in both formats. For D32F they are
canonicalized like every other incoming depth. For D24 an exported value
``f`` becomes ``round(clamp(f, 0.0, 1.0) x 16777215)``, where a NaN and a
negative zero become 0. The product is exact (it has at most 48 significant
bits) and is rounded once to the nearest integer, with ties to even. The
result is then the lane's incoming depth, and depth clamp, when on, applies to
it as to any other incoming depth.

Memory layout
-------------

The three surfaces have their own 4 KiB aligned bases. Tiles are numbered in
surface order,

``tile_index = layer x tiles_x x tiles_y + tile_y x tiles_x + tile_x``

with ``tiles_x = ceil(width / 8)`` and ``tiles_y = ceil(height / 8)``. Partial
tiles at the right and bottom edges are stored whole. Their pixels outside
the surface are never covered and hold the clear value or whatever memory held.

The depth, stencil and metadata surfaces must not overlap, and no query result
address may lie inside any of them. The block does not check this. Where memory
is shared, its contents, the result, and the samples, bounds, pass masks and
HiZ answers of the tiles stored there are undefined.

Depth surface
~~~~~~~~~~~~~

A tile takes ``m x 256`` bytes at ``depth_base + tile_index x m x 256``. It is
arranged as four chunk rows of ``m x 64`` bytes, and chunk ``k`` (0 to 3) of
block ``s`` lies at tile offset ``(k x m + s) x 64``. A QUARTER block uses chunk
0, a HALF block chunks 0 and 1, and a RAW block all four. Addressing never
depends on compression, and an all-RAW tile is one contiguous run of
``m x 256`` bytes.

A RAW block holds 64 little-endian 32-bit words. Chunk ``k`` holds pixel rows
``2k`` and ``2k + 1``, and the word of pixel ``(x, y)`` lies at byte
``(y mod 2) x 32 + x x 4`` of its chunk. D24 words have bits [31:24] zero and
D32F words hold the IEEE bits.

Stencil surface
~~~~~~~~~~~~~~~

A tile takes ``m x 64`` bytes at ``stencil_base + tile_index x m x 64``. The
stencil of sample ``s`` of pixel ``(x, y)`` is at tile offset
``s x 64 + y x 8 + x``. Stencil is never compressed.

Metadata surface
~~~~~~~~~~~~~~~~

Each tile has one little-endian 64-bit entry at ``meta_base + tile_index x 8``.

========= ===================== ==============================================
Bits      Field                 Meaning
========= ===================== ==============================================
[23:0]    ``zmin``              HiZ minimum bound
[47:24]   ``zmax``              HiZ maximum bound
[49:48]   block 0 state         0 CLEARED, 1 QUARTER, 2 HALF, 3 RAW
[51:50]   block 1 state
[53:52]   block 2 state
[55:54]   block 3 state         States of blocks ``s >= m`` are written as CLEARED
[56]      ``stencil_cleared``   The tile's stencil equals the stencil clear value
[63:57]   spare                 Written as zero
========= ===================== ==============================================

A CLEARED block's samples equal the surface's depth clear value and its memory
is not read. The bounds are 24 bits. For D24 a bound is the value itself. For
D32F a bound is bits [31:8] of the order, rounded down, and a bound ``b``
stands for the orders ``b x 256`` (lower end) to ``b x 256 + 255`` (upper end).
The bounds always *bracket* the tile: the lower end of ``zmin`` is at most the
order of every stored sample and of every write to the tile still in flight,
and the upper end of ``zmax`` is at least every such order. ``zmin`` 0x000000
and ``zmax`` 0xFFFFFF bracket any tile.

Compressed block formats
~~~~~~~~~~~~~~~~~~~~~~~~

The codec works on the orders of a block's samples (see Depth values), so D24
blocks compress as integers and D32F blocks as ordered bit patterns. A block is
an ``N x N`` grid of ``W``-bit orders, ``N = 8`` and ``W = 32`` in the product,
and ``z(x, y)`` is the order of sample ``p = y x N + x``. Every sum, difference
and product below is taken modulo ``2^W``, so every difference has a ``W``-bit
field. A residual field of ``k`` bits holds the low ``k`` bits of a difference
whose signed ``W``-bit value lies in ``-2^(k-1)`` to ``2^(k-1) - 1``, and the
decoder sign-extends it. Compression is lossless because the encoder only picks
a format in which every sample is reconstructed exactly.

The fields below are numbered in the block's *image*, a little-endian bit
string in which chunk ``k`` is bits ``[C(k + 1) - 1 : Ck]`` with
``C = N^2 x W/4`` (512 bits at ``N = 8``, ``W = 32``) and byte ``b`` of a chunk
is bits ``[8b + 7 : 8b]``. A RAW image holds ``z`` of sample ``p`` at
bits ``[W x p + W - 1 : W x p]``, which is the word order of the RAW layout in
Depth surface, and the stored word is converted back from its order. The
encoder sets every image bit that no field of the state uses to zero, and the
decoder ignores those bits, including the three QUARTER residual slots that
are always zero.

Two residual widths follow from ``N`` and ``W``, so the same design can be
built and proved at a smaller size.

======== ======================================== ================ ================
Width    Formula                                  N = 8, W = 32    N = 4, W = 16
======== ======================================== ================ ================
``kQ``   ``floor((N^2 x W/4 - 3W) / N^2)``        6                1
``kH``   ``floor((N^2 x W/2 - N^2 - 6W) / N^2)``  12               1
======== ======================================== ================ ================

Both widths must be at least 1, so ``N = 4`` needs ``W >= 16``. The
measurements behind these widths and the HALF rule are in the DDPCM format
study.

QUARTER
^^^^^^^

A QUARTER block is one plane whose second differences are small. It uses
``N^2 x W/4`` bits (512, chunk 0).

========================= ================== ========= ========================================
Bits (formula)            Bits (N=8, W=32)   Field     Value
========================= ================== ========= ========================================
``[W-1:0]``               [31:0]             ``A``     ``z(0,0)``
``[2W-1:W]``              [63:32]            ``DX``    ``z(1,0) - z(0,0)``
``[3W-1:2W]``             [95:64]            ``DY``    ``z(0,1) - z(0,0)``
``[3W + kQ x p +: kQ]``   ``[96 + 6p +: 6]`` ``e[p]``  Residual of sample ``p``, zero for
                                                       ``p = 0, 1, N``
``[N^2 W/4-1:3W+kQ N^2]``  [511:480]                   Zero, present only when
                                                       ``3W + kQ N^2 < N^2 W/4``
========================= ================== ========= ========================================

The residuals are second differences along the columns, except in rows 0 and
1, which hold second differences along the row and differences of the column
steps:

- ``e(x, 0) = z(x, 0) - 2 z(x-1, 0) + z(x-2, 0)`` for ``x >= 2``
- ``e(x, 1) = z(x, 1) - z(x, 0) - z(x-1, 1) + z(x-1, 0)`` for ``x >= 1``
- ``e(x, y) = z(x, y) - 2 z(x, y-1) + z(x, y-2)`` for ``y >= 2``

A planar block rounded to integers has residuals between -2 and 2. The decoder
adds a plane to a narrow correction made of prefix sums of the residuals:

``z(x, y) = A + x DX + y DY + S(x) + y T(x) + C(x, y)``

with ``S(x)`` the sum of ``(x - k + 1) e(k, 0)`` over ``k = 2 .. x``, ``T(x)``
the sum of ``e(k, 1)`` over ``k = 1 .. x``, and ``C(x, y)`` the sum of
``(y - k + 1) e(x, k)`` over ``k = 2 .. y``. At ``N = 8`` the correction is at
most ``91 x 2^(kQ-1)`` in magnitude.

HALF
^^^^

A HALF block is two planes, side 0 and side 1, separated by an edge, and every
sample has a residual against the plane of its side. It uses ``N^2 x W/2``
bits (1,024, chunks 0 and 1).

=========================== ====================== ========= ========================================
Bits (formula)              Bits (N=8, W=32)       Field     Value
=========================== ====================== ========= ========================================
``[W-1:0]``                 [31:0]                 ``A0``    Side 0 plane at ``(0,0)``
``[2W-1:W]``                [63:32]                ``DX0``   Side 0 step along ``x``
``[3W-1:2W]``               [95:64]                ``DY0``   Side 0 step along ``y``
``[4W-1:3W]``               [127:96]               ``A1``    Side 1 plane at ``(0,0)``
``[5W-1:4W]``               [159:128]              ``DX1``   Side 1 step along ``x``
``[6W-1:5W]``               [191:160]              ``DY1``   Side 1 step along ``y``
``[6W + p]``                ``[192 + p]``          ``m[p]``  Side of sample ``p``
``[6W+N^2+kH x p +: kH]``   ``[256 + 12p +: 12]``  ``r[p]``  Residual of sample ``p``
=========================== ====================== ========= ========================================

The decoder computes ``z(x, y) = As + x DXs + y DYs + r[p]`` with
``s = m[p]``.

The encoder takes its planes from the four corners, numbered 0 for
``(0, 0)``, 1 for ``(N-1, 0)``, 2 for ``(0, N-1)`` and 3 for ``(N-1, N-1)``.
The plane of a corner ``(xc, yc)`` has the steps to the corner's neighbours
inside the block, and its anchor is extrapolated to ``(0, 0)``:

- ``DX = z(1, yc) - z(0, yc)`` when ``xc = 0``, else ``z(N-1, yc) - z(N-2, yc)``
- ``DY = z(xc, 1) - z(xc, 0)`` when ``yc = 0``, else ``z(xc, N-1) - z(xc, N-2)``
- ``A = z(xc, yc) - xc DX - yc DY``

A sample *fits* a corner when its residual against that corner's plane fits
``kH`` bits. The encoder tries the corner pairs ``(c0, c1)`` in the order
(0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3), and takes the first pair for
which every sample fits ``c0`` or ``c1``. Side 0 is the plane of ``c0`` and side
1 the plane of ``c1``. A sample that fits ``c0`` is on side 0, even when it also
fits ``c1``, and every other sample is on side 1. Both planes are written even
when side 1 has no sample. Because a straight edge leaves at least one corner on
each side, an edge between two planes is covered whenever each side's corner has
its step neighbours on its own side.

Encoder choice
^^^^^^^^^^^^^^

The encoder writes QUARTER when every residual ``e`` fits ``kQ`` bits, else
HALF when a corner pair covers the block, else RAW. The state is never CLEARED.
"Smallest format" means the smallest of these candidates. A block that two
planes could hold but no corner pair covers is written RAW, for example a
plane with one sample raised by 2,048, or a triangle vertex inside the block.
Its min and max outputs are the exact smallest and largest order of the block
in every state. The encoder and the decoder each take one block per clock.

Hierarchical Z test
-------------------

Every tile beat is tested against its tile's bounds under the draw's depth
function. The tile range is canonicalized and taken in order,
``rmin = order(zmin)`` and ``rmax = order(zmax)``. When depth clamp is on, the
range is first clamped to the clamp range, because the datapath stores clamped
values. ``lo`` is the lower end of the tile's ``zmin`` and ``hi`` the upper end
of its ``zmax``, after merging the ranges of earlier tiles of the same tile
that are still in flight.

========== =============================== ==============================
Function   REJECT when                     ACCEPT when
========== =============================== ==============================
LESS       ``rmin >= hi``                  ``rmax < lo``
LEQUAL     ``rmin > hi``                   ``rmax <= lo``
GREATER    ``rmax <= lo``                  ``rmin > hi``
GEQUAL     ``rmax < lo``                   ``rmin >= hi``
EQUAL      ``rmax < lo`` or ``rmin > hi``  never
NOTEQUAL   never                           ``rmax < lo`` or ``rmin > hi``
ALWAYS     never                           always
NEVER      always                          never
========== =============================== ==============================

The answer is FINE when neither column holds, and in these cases whatever the
table says:

- the tile's range is flagged unusable,
- the draw exports depth.

A draw with late Z that does not export depth is tested like any other draw,
because discard and alpha-to-coverage only remove samples.

A REJECT becomes FINE when the stencil test is on and, for the tile's facing,
the fail or depth-fail operation is not KEEP and the write mask is not zero,
because rejected samples would still change stencil.

ACCEPT means every covered sample passes the depth compare, so the datapath
forces the depth compare of that tile's packets to pass. The bounds test and
the stencil test still apply.

After a tile that is not rejected is answered, its range is merged into the
tile's bounds: the clamped range in general, and the clamp range (clamp on) or
the whole format range (clamp off) when the range is unusable or the draw
exports depth. The clamp range is the set of values the clamp can produce,
which is ``clamp_max`` alone when ``clamp_min`` lies above it. The bounds
tighten only from exact contents, at eviction or write-back of a tile the cache
no longer uses, at CLEAR and at RESUMMARIZE. Every eviction of a tile, clean or
dirty, and every write-back by FLUSH sets its bounds to the exact minimum and
maximum of its samples in the tile cache, with the lower bound rounded down for
D32F, so a small occluder drawn over a far tile tightens that tile's bounds
once the cache lets it go. The update is applied before any later use of the
tile can read the entry.

Any answer is correct as long as it is safe. REJECT is safe when no covered
sample of the tile's would-be packets passes and no stencil would change.
ACCEPT is safe when every covered sample passes the depth compare. FINE is
always safe. A testbench checks safety against the exact buffer, not the
answer itself.

Fine test
---------

Each covered lane of a packet is tested against the stored sample in this
order.

1. Depth bounds test, when enabled: the stored depth must lie in
   ``[bounds_min, bounds_max]`` by order. A lane that fails it changes nothing
   and does not pass.
2. Stencil test, when enabled, with the state of the tile's facing:
   ``(reference AND read_mask) FUNC (stored AND read_mask)``.
3. Depth test: ``incoming FUNC stored`` by order, where ``incoming`` is the
   canonical lane depth, clamped by order to ``[clamp_min, clamp_max]`` when
   depth clamp is on, that is ``min(max(incoming, clamp_min), clamp_max)``.
   When ``clamp_min`` lies above ``clamp_max`` every lane therefore becomes
   ``clamp_max``. It passes unconditionally on an ACCEPT tile.
4. Stencil update, when the stencil test is enabled: the fail operation when
   the stencil test failed, the depth-fail operation when the stencil test
   passed and the depth test failed, and the pass operation when both passed.
   The new value is ``(stored AND NOT write_mask) OR (result AND write_mask)``.
5. Depth update: the incoming (clamped) depth is stored when the stencil and
   depth tests pass and depth write is on.

A lane passes when it is covered and passes the bounds, stencil and depth tests.
Uncovered lanes change nothing. Stencil operations are KEEP, ZERO, REPLACE (the
reference), INCR_SAT and DECR_SAT (saturating at 255 and 0), INVERT, INCR_WRAP
and DECR_WRAP. With the stencil test off, stencil is neither tested nor
written. Every sample passes the stencil test when its function is ALWAYS.

Ordering and conflicts
----------------------

Every update to a sample lands in primitive order, and nothing is lost or
applied twice. The block keeps these orders.

- Tile beats, HiZ answers and packets are handled in arrival order. Two tiles
  of the same tile address are tested in order, and the second sees the
  widening of the first even when the first has not reached memory.
- Early-Z packets reach the datapath in arrival order, and two packets on the
  same samples (same tile, same packet slot) are applied in that order, with
  the second reading the first's result. Results leave in packet order.
- A metadata entry is updated by the HiZ commit, by tile-cache evictions and by
  clears. Each update is an atomic read-modify-write, and an update accepted
  before a lookup is seen by that lookup.
- An evicted tile, clean or dirty, stays visible to the tile cache until its
  metadata update (written blocks and exact bounds) has been applied. A new use of that tile
  waits for it and then reads the tile back from memory.
- On the AXI port a read never passes an outstanding write to the same 64-byte
  line, and writes to one line from different streams are ordered by their
  responses.
- CLEAR_DEPTH, DECOMPRESS, RESUMMARIZE, FLUSH and SET_DEPTH_SURFACE see every
  update of every earlier draw and none of a later draw. A state change never
  affects a draw that has begun.
- A late quad is *outstanding* from its shader request until it has been
  tested. Quads at one quad position (layer, ``quad_x``, ``quad_y``) are tested
  in primitive order, whatever the order of their returns. An early packet
  that reaches the scoreboard while any quad of its tile and packet slot has a
  late quad outstanding, covered by the packet or not, is converted, so it is
  tested after that quad. A late quad counts as outstanding from the moment
  its packet reaches the scoreboard, before its request is sent.
- An early packet with no such conflict is tested in packet order with other
  early packets. Packets reach the scoreboard in arrival order, so an early
  packet behind a late or converted packet waits while that packet waits for a
  free scoreboard tag (held by a quad in the shader) or for room toward the
  shader. It never waits for a shader return otherwise.
- A fully discarded quad (empty return coverage) still takes its turn at its
  position, and its result has an empty mask.
- A tile's slot stays reserved until its last packet and its last late quad
  have been tested. Query counts include late quads, and a query result is
  written only after every late quad of its draws has been tested.

Errors
------

An AXI error response (SLVERR or DECERR) never hangs the block. Each failed
burst sets AXI_ERR_INFO and the address when none is held, counts in
AXI_ERR_COUNT and sets IRQ_STATUS[1].

- A failed tile fill installs, in each failed chunk of a RAW block and in the
  whole of a QUARTER or HALF block with a failed chunk, a depth inside the tile's
  bounds (the lower end of ``zmax``, and for D32F clamped by order to the
  range from -infinity to +infinity), and marks the tile dirty so that memory
  later matches what the block used. Every sample of a tile with a failed
  fill is undefined until it is overwritten or cleared.
  A failed stencil fill installs the stencil clear value, with the same
  caveat.
- A failed metadata fill installs entries with every block CLEARED, the
  stencil-cleared bit set and bounds 0x000000 to 0xFFFFFF, marked dirty.
- A failed write leaves that memory undefined.
- A failed clear or decompress read leaves the tiles it covers undefined.

Failed bursts are recorded one at a time, so none is lost when several fail
close together. A read and a write whose last responses arrive in the same
cycle are both recorded, and either can be recorded first.

A malformed command is dropped and reported as described under `Commands`_.

Reset
-----

The block has one clock domain, so a reset resets all of it. While ``rst_ni``
is low and for three cycles after it rises, every ready output of the streaming
ports is low, every valid output is low, ``apb_pready_o`` is low, ``irq_o`` is
low and ``qactive_o`` is low. The block ignores its input valids,
``apb_psel_i`` and its input readies for the same time, so no port transfers
anything while the logic behind it is in reset. Two of these cycles are the
reset synchronizer, and the third is a register that opens the ports once the
synchronized reset has been released. After reset every register holds its reset value,
the command FIFO is empty, no surface is set, every context is free, and both
caches are empty. Dirty data in the caches at reset is lost, and memory is not
written. Outstanding AXI transactions are abandoned, so the AXI subordinate
must be reset together with the block. The rasterizer and the consumers of HiZ
answers and results must be reset together with the block. A packet carries no
tile identity, so packets of a tile answered before a reset would be joined to
the first tile answered after it, and a tile whose answer is lost in a reset
is never answered. The ports open in the fourth cycle after ``rst_ni`` rises,
so the first APB transfer can happen in that cycle. An APB access whose setup
phase starts on the edge where ``rst_ni`` rises completes in that cycle. Tiles
and commands wait for the Q-channel as described below.

A reset leaves the Q-channel in Q_STOPPED, whatever its state before, and a
drain in progress is abandoned. ``qaccept_no`` and ``qdeny_o`` are low while
``rst_ni`` is low. ``qreq_ni`` may change during reset, and its level when
``rst_ni`` rises puts the channel in Q_STOPPED (low) or Q_EXIT (high), after
which the rules of `Q-channel states`_ apply. After reset the block is quiesced
with both caches empty, and its ports behave as described under `Quiesced`_
(``tile_ready_o`` low, CMD_PUSH words held in the FIFO, APB accesses answered),
and STATUS[3] reads 1. The synchronizer first samples ``qreq_ni`` on the third
rising edge after ``rst_ni`` rises. With ``qreq_ni`` high through and after
reset, or raised no later than the first cycle after ``rst_ni`` rises,
``qaccept_no`` is high from the sixth cycle after ``rst_ni`` rises, two cycles
after the ports open, and from that cycle tiles are taken and the commands in
the FIFO execute. A later rise of ``qreq_ni`` is answered as described under
`Exit`_. ``qdeny_o`` never rises out of reset, because a deny answers only a
request made in Q_RUN.

Power and quiescence
--------------------

Every unit has its own clock enable. A unit is clocked while it holds work,
while any valid or strobe toward it is high, and for a few cycles after that.
A valid on an input clocks the unit behind it in the same cycle, so a transfer
is never lost or delayed by gating, and every ready keeps the timing it has
without gating. An APB access clocks the command front end in both its phases,
so registers are always answered without wait states. The block is *idle*
when every unit reports idle, no command waits in the FIFO (commands held
while quiesced do not count) and no valid is offered on the tile, packet,
shader return or AXI response inputs. Every unit's clock enable is low within
16 cycles of the block going idle.

Each tile-cache bank, tag and register-file macro has its chip enable high
only in a cycle in which it is read or written. PWR_STATUS shows the unit
clock enables and the bank chip enables.

Q-channel states
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - ``qreq_ni``
     - ``qaccept_no``
     - ``qdeny_o``
     - Block
   * - Q_RUN
     - high
     - high
     - low
     - Normal operation
   * - Q_REQUEST
     - low
     - high
     - low
     - Drain in progress, or the deny decision not yet made
   * - Q_STOPPED
     - low
     - low
     - low
     - Quiesced
   * - Q_EXIT
     - high
     - low
     - low
     - Leaving quiescence
   * - Q_DENIED
     - low
     - high
     - high
     - Request denied, running normally
   * - Q_CONTINUE
     - high
     - high
     - high
     - Deny being withdrawn

The power controller lowers ``qreq_ni`` only in Q_RUN and raises it only in
Q_STOPPED or Q_DENIED. ``qaccept_no`` and ``qdeny_o`` change only in response
to ``qreq_ni``, apart from a reset (see `Reset`_). They never change in the
same cycle, and ``qdeny_o`` stays high until ``qreq_ni`` has returned high.

Deny or drain
~~~~~~~~~~~~~

The block decides once, in the first cycle in which it sees ``qreq_ni`` low.
It denies when the command FIFO holds a word or a command is executing, or
when a draw is open, that is its DRAW_BEGIN has executed and its end-of-draw
beat has not been taken. ``qdeny_o`` then rises within four cycles of
``qreq_ni`` falling, the block runs normally, and ``qdeny_o`` falls within
four cycles of ``qreq_ni`` rising.

Otherwise it drains and then accepts. From the decision on, the block

1. takes no command from the FIFO and no tile (``tile_ready_o`` low),
2. keeps taking packets of tiles taken before the decision and shader
   returns, and sends their results and shader requests, until every context
   has retired and every query result has been written,
3. writes back every dirty tile and metadata line, as FLUSH does but without
   touching FENCE or IRQ_STATUS[0],
4. waits until every AXI transaction has had its last response,
5. lowers ``qaccept_no``.

The drain has no time bound, because it waits for the rasterizer to send the
packets of answered tiles and for the shader to return every late quad. A
request that is neither denied nor accepted means a missing packet or return.

A CMD_PUSH whose access phase falls in the decision cycle does not count toward
a deny, because its word enters the FIFO at the end of that cycle. When the
block then drains, the word is held like a word pushed during the drain and
executes after exit.

Quiesced
~~~~~~~~

While quiesced every unit is idle and its clock is stopped, and the ports
behave as follows.

.. list-table::
   :header-rows: 1

   * - Port
     - From the decision to drain until exit
   * - Tile
     - ``tile_ready_o`` low
   * - Packet
     - ``pkt_ready_o`` high only for packets of tiles taken before the
       decision. Once quiesced no such tile remains and ``pkt_ready_o`` is low
   * - HiZ answer, result, shader request
     - Answers, results and requests of the drained work leave as usual. Once
       quiesced every valid is low
   * - Shader return
     - ``sh_ret_ready_o`` high as always. Once quiesced no quad is
       outstanding, so a return is a protocol error
   * - AXI
     - Transactions of the drain are issued and completed. Once quiesced no
       transaction is outstanding and ``axi_ar_valid_o``, ``axi_aw_valid_o``
       and ``axi_w_valid_o`` are low
   * - APB
     - Answered without wait states as in Q_RUN. A CMD_PUSH word goes into the
       FIFO, or is refused with PSLVERR when the FIFO is full, and its command
       executes only after exit
   * - ``irq_o``
     - Follows IRQ_STATUS and IRQ_ENABLE as in Q_RUN. An AXI error of a drain
       write-back is reported as usual
   * - ``qactive_o``
     - High while the command FIFO holds a word or a tile, packet or shader
       return valid is offered, low otherwise

``qactive_o`` is high, in every state, while the block holds work (a unit not
idle, a word in the command FIFO, an open draw) or a tile, packet or shader
return valid is offered, and low during reset and the three cycles after it.
It is combinational from these
inputs and the power controller must synchronize it.

The power controller may stop ``clk_i`` in Q_STOPPED, because every unit is
idle and no transaction is outstanding. No APB access may start while
``clk_i`` is stopped. ``apb_pready_o`` stays high and ``qactive_o`` does not
follow ``apb_psel_i``, so such an access would complete with no effect.

Exit
~~~~

When ``qreq_ni`` rises in Q_STOPPED, ``qaccept_no`` rises within four cycles,
and commands and tiles are taken again from the cycle in which it is high. The
caches keep their lines, every one of them clean, and commands pushed while
quiesced execute in order. A request in Q_RUN right after exit is decided
afresh.
