Interface
=========

This note specifies what is seen at the ports of ``mdr_rast``: the signals, the registers, the command ring, the memory formats that the block reads and writes, the shading-stage payloads, and the behaviour on reset and abort. The arithmetic that decides which samples are covered and what values they get is in ``spec.rst``.

Ports
-----

The block has one clock ``clk_i`` and one active-low asynchronous reset ``rst_ni``. The reset is deasserted inside the block through a two-stage synchronizer, so the block leaves reset on the second rising edge after ``rst_ni`` rises. While the block is in reset every ``valid`` and ``ready`` output is low, so no port accepts a transfer.

.. list-table::
   :header-rows: 1

   * - group
     - direction
     - description
   * - ``s_axil_*``
     - subordinate
     - AXI4-Lite, 12-bit address, 32-bit data. Registers below. ``*prot`` is ignored. Responses are OKAY, or SLVERR for an address that is not a register.
   * - ``m_axi_*``
     - manager
     - AXI4, 32-bit address, 128-bit data, 4-bit ID. INCR bursts of 1 to 16 beats of 16 bytes (``*size`` = 4), never crossing a 4 KB boundary. At most 16 read and 16 write bursts outstanding. ``*cache`` = 0011, ``*prot`` = 000, ``*lock`` = 0.
   * - ``sh_out_*``
     - source
     - valid/ready quad stream to the shading stage
   * - ``sh_ret_*``
     - sink
     - valid/ready stream of shaded quads, one per ``sh_out`` quad, in the same order
   * - ``irq_o``
     - output
     - level interrupt, the OR of ``IRQ_STATUS & IRQ_ENABLE``

AXI IDs identify the clients. Reads: 0 ring, 1 index, 2 vertex, 3 bin list, 4 record, 5 tile load. Writes: 0 binner, 1 fence and signature record, 2 tile store. Responses within one ID are expected in order, as AXI requires. Responses of different IDs may be reordered by the memory.

Shading-stage payloads
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``sh_out_x``, ``sh_out_y``
     - 13
     - pixel position of the quad's top-left pixel (both even)
   * - ``sh_out_cov``
     - 16
     - covered samples after clip rectangles and early depth, bit ``4*p + s`` for pixel ``p = 2*dy + dx`` and sample ``s``
   * - ``sh_out_draw``
     - 8
     - draw-state slot of the primitive
   * - ``sh_out_seq``
     - 16
     - primitive sequence number in the pass, modulo 2^16
   * - ``sh_out_front``
     - 1
     - primitive is front-facing (always 1 for lines and points)
   * - ``sh_out_attr``
     - 1024
     - per pixel ``p`` and attribute ``i`` at bits ``256*p + 32*i``: binary32 perspective-correct attribute value
   * - ``sh_ret_color``
     - 128
     - RGBA8 per pixel ``p`` at bits ``32*p``, R in the low byte
   * - ``sh_ret_kill``
     - 16
     - samples to discard, same bit order as ``sh_out_cov``

A quad is sent on ``sh_out`` only for draws with external shading (``shade_ext`` = 1), only with a non-zero coverage, and not during an abort. At most 64 quads are outstanding between ``sh_out`` and ``sh_ret``, because each holds an entry of the color back end's in-order queue of 64 entries, which bypass quads and tokens share. The block accepts ``sh_ret`` while its input slice of two entries has room. The slice passes a return on when that quad is the oldest item of the in-order queue and the order queue behind it has room, so ``sh_ret_ready`` can fall while bypass quads ahead of the returned quad wait, while the tile buffer holds back color writes, and while late depth responses are outstanding.

Registers
---------

All registers are 32 bits wide at word addresses. Address bits 1:0 are ignored. Byte strobes are honoured on RW registers. Reserved bits read as zero.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - description
   * - 0x000
     - ``ID``
     - RO
     - 0x4D445231
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010200
   * - 0x008
     - ``CTRL``
     - RW
     - bit 0 ``ENABLE``: the ring is processed while set. Bit 1 ``ABORT``: writing 1 aborts the current pass, reads as 0.
   * - 0x00C
     - ``STATUS``
     - RO
     - bit 0 ``IDLE``, bit 1 ``PASS_ACTIVE``, bit 2 ``POOL_STALL``, bit 3 ``RING_HALT``, bits 6:4 phase (0 idle, 1 geometry, 2 render, 3 draining after abort)
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - bit 0 fence, bit 1 command error, bit 2 bus error (also a ring read error), bit 3 pool exhausted, bit 4 time limit, bit 5 pass end (also of an aborted pass), bit 6 signature mismatch
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - same bits as ``IRQ_STATUS``
   * - 0x018
     - ``RING_BASE``
     - RW
     - ring start, 16-byte aligned (bits 3:0 read as zero)
   * - 0x01C
     - ``RING_SIZE``
     - RW
     - ring size in bytes, a power of two from 64 to 2^24
   * - 0x020
     - ``RING_RPTR``
     - RW
     - byte offset of the next command to be read. Writable only while ``ENABLE`` is clear or ``RING_HALT`` is set; a write clears ``RING_HALT``.
   * - 0x024
     - ``RING_WPTR``
     - RW
     - byte offset after the last command written by the host, 16-byte aligned. The doorbell.
   * - 0x028
     - ``TIME_LIMIT``
     - RW
     - render-time limit of a pass in cycles, 0 for none. Taken at each ``BEGIN_PASS``.
   * - 0x02C
     - ``ERR_ADDR``
     - RO
     - bus address of the first bus error (the start address of its burst), or ring offset of the command that failed for a command error or ring read error, or for a time limit the ring offset of the command that the command processor is executing when the limit fires (the ``END_PASS`` once the geometry phase has ended), since bits 1, 2 and 4 of ``IRQ_STATUS`` were last all clear. ``ERR_ADDR`` and ``ERR_INFO`` keep their values until the next such error.
   * - 0x030
     - ``ERR_INFO``
     - RO
     - bits 2:0 pass status code of the error, bit 3 write, bits 6:4 client ID
   * - 0x034
     - ``POOL_EXT_BASE``
     - RW
     - base of a pool extension region, 64-byte aligned
   * - 0x038
     - ``POOL_EXT_END``
     - RW
     - end (exclusive) of the extension region, 64-byte aligned
   * - 0x03C
     - ``POOL_EXT_ARM``
     - WO
     - a write of any value arms the extension, taken only while ``POOL_STALL`` is set
   * - 0x040
     - ``CNT_REJECT``
     - RW
     - primitives (triangles, lines and points) rejected by the guard band, since written. It wraps modulo 2^32.
   * - 0x044
     - ``CNT_CULL``
     - RW
     - primitives dropped as culled, zero area or outside the target, since written. It wraps modulo 2^32.
   * - 0x048
     - ``LAST_TILE``
     - RO
     - index of the last tile stored since reset, 0 before the first. A pass that stores no tile leaves it as it was.
   * - 0x04C
     - ``PASS_COUNT``
     - RO
     - passes ended since reset
   * - 0x050
     - ``SIG_STATUS``
     - RO
     - status word of the last signature pass, laid out as word 1 of its record, with bit 30 set when the record's write got an error response. A read also loads the read latch of ``SIG_PASS`` and ``SIG_0`` to ``SIG_7`` from that pass.
   * - 0x054
     - ``SIG_PASS``
     - RO
     - pass number in the read latch
   * - 0x058
     - ``SIG_MISMATCH``
     - W1C
     - bits 7:0: the OR of the mismatch masks of every signature pass since the bits were cleared
   * - 0x05C
     - ``SIG_FIRST``
     - RO
     - pass number of the last pass that set a bit of ``SIG_MISMATCH`` while none was set
   * - 0x060 + 4r
     - ``SIG_0`` to ``SIG_7``
     - RO
     - signature of region r in the read latch
   * - 0x080
     - ``HIZ_DROPPED``
     - RO
     - bits 30:0 the number of blocks that hierarchical depth dropped in the last ended pass, held at 2^31 - 1 if it would go past. Bit 31 valid: set when that pass completed (status 0), clear after an abort of any kind.

A pass with at least one signature region enabled is called a signature pass below. The host reads ``SIG_STATUS`` first and then ``SIG_PASS`` and the signatures it needs, which all come from the one pass that ``SIG_STATUS`` described, whatever passes end in between. Until the first read of ``SIG_STATUS`` after reset the latch reads as zero.

Concurrent accesses resolve as follows.

* A read returns the values that the registers hold in the cycle after its AR handshake.
* A write-one-to-clear of ``IRQ_STATUS`` or ``SIG_MISMATCH`` clears only the bits that events set before the later of its AW and W handshakes. A bit that an event sets at the edge of that handshake or after it stays set, however long the write then waits in the block, so the event wins over a clear in its own cycle.
* A pass end reaches the registers in two steps. Let the pass end at the command processor in cycle b, which for a signature pass is the cycle in which its record's write response arrives there (see the timing in Pass sequence). ``STATUS.PASS_ACTIVE`` reads 0 from cycle b + 1. ``PASS_COUNT``, bits 5 and 6 of ``IRQ_STATUS``, ``HIZ_DROPPED`` and the signature registers but ``SIG_FIRST`` change together at the clock edge that ends cycle b + 1, called the pass-end edge in the next two items.
* A read of ``SIG_STATUS`` whose AR handshake takes place before the pass-end edge returns the status of the pass before and latches that pass's number and signatures, so the read and the reads behind it see the earlier pass. A pass end never changes the latch.
* A write-one-to-clear of ``SIG_MISMATCH``, or of bit 6 of ``IRQ_STATUS``, whose AW and W handshakes have both taken place by the pass-end edge leaves the bits that the pass sets still set. ``SIG_FIRST`` takes the new pass number when the pass sets a bit and no bit of ``SIG_MISMATCH`` survives the writes whose handshakes took place by the pass-end edge. It changes at the edge after the pass-end edge, or, when one of those writes has not yet taken effect by then, at the edge at which the last of them takes effect.
* ``RING_WPTR`` may be written at any time. The command processor compares it with its read pointer each cycle and fetches while they differ. A write of a value equal to the read pointer stops fetching after the current command.
* ``RING_RPTR`` is read by the host as the command processor's own pointer. A write while the ring is being processed is ignored with an OKAY response.
* ``POOL_EXT_ARM`` written in the same cycle as ``CTRL.ABORT`` is ignored: the abort wins. Writes to ``POOL_EXT_ARM`` while the binner is not stalled are ignored.
* ``TIME_LIMIT`` written during a pass takes effect at the next ``BEGIN_PASS``.
* A counter written in the same cycle as an increment takes the written value.
* The AXI4-Lite port is never blocked by the pipeline: an access presented while no other is outstanding has its response within 6 cycles of the later of its AW and W, or of its AR, with the host ready for it, whatever the block is doing.
* The host keeps the ring, fence records, signature records, vertex and index buffers, bin table, pool and render target apart. Where they overlap, the order of the block's reads and writes to the shared bytes is free, so their contents are undefined, but the pass still ends, its fence is written, and later passes on separate buffers are exact. Its status is 0 unless a read that an overwritten entry or link sends outside the memory gets an error response, which ends it as a bus error.
* Writes of one client reach memory in the order issued (one AXI ID each). Writes of different clients, for example a tile store and a fence of the same pass, are ordered only by the pass sequence: a fence is written after every store of its pass has its response, and after the pass's signature record has its response.

Command ring
------------

The ring is a circular buffer of 16-byte beats in memory at ``RING_BASE``. A command is one or more beats. Word 0 of the first beat holds the opcode in bits 7:0 and the command length in beats in bits 15:8. The command processor fetches the ring in bursts up to the write pointer, never across the ring's end or a 4 KB boundary, and executes commands in order.

.. list-table::
   :header-rows: 1

   * - opcode
     - command
     - beats
     - words after word 0
   * - 0x00
     - ``NOP``
     - 1
     - none
   * - 0x01
     - ``SET_STATE``
     - 3
     - words 1 to 8: the draw state (below)
   * - 0x02
     - ``BEGIN_PASS``
     - 7
     - words 1 to 25: the pass layout (below)
   * - 0x03
     - ``DRAW``
     - 3
     - 1: bits 2:0 topology, bits 5:4 index type (0 none, 1 16-bit, 2 32-bit), bit 8 restart enable. 2: vertex base. 3: vertex stride in bytes (bits 11:0, a multiple of 4). 4: index base, a multiple of the index size. 5: first (vertex or index number). 6: count (vertices or indices). 7: restart index
   * - 0x04
     - ``END_PASS``
     - 1
     - none
   * - 0x05
     - ``FENCE``
     - 1
     - 1: address of the 16-byte fence record (16-byte aligned). 2: value
   * - 0x06
     - ``SIGNATURE``
     - 7
     - words 1 to 27: the signature configuration (below)

Topologies: 0 point list, 1 line list, 2 line strip, 3 triangle list, 4 triangle strip, 5 triangle fan.

Each ``DRAW`` uses a snapshot of the draw state in a table of 256 slots. Snapshots take slots from 0 in each pass. The first ``DRAW`` of a pass takes slot 0, and a later ``DRAW`` takes the next slot when its draw state differs from the last snapshot, else that snapshot's slot. ``sh_out_draw`` and the record carry the slot.

A command with an unknown opcode, a length that does not match its opcode, ``SET_STATE`` or ``DRAW`` outside a pass, or ``BEGIN_PASS`` or ``SIGNATURE`` inside a pass is a command error. Inside a pass means after ``BEGIN_PASS`` and before that pass's ``END_PASS``. A ``DRAW`` whose draw state differs from the last snapshot of the pass when the table already holds 256 snapshots is a command error too, and so is a ``SIGNATURE`` whose record base has any of bits 5:0 set or whose slot count is not a power of two from 1 to 256 (0 included), and so is the 17th ``FENCE`` inside one pass (below). Like every command error these abort the pass if one is active and set ``RING_HALT``. Every one of these errors but the full draw-state table is found at the command's header beat, which holds words 0 to 3, and a command refused there changes nothing: a refused ``SET_STATE`` leaves the draw state as it was, and a refused ``SIGNATURE`` leaves the signature configuration and its record count n (below) as they were. While the command processor skips the rest of an aborted pass, it checks a ``SIGNATURE`` only for its length, as it does a ``DRAW`` or ``SET_STATE``. A ``BEGIN_PASS`` there is a command error, as inside a pass. ``FENCE`` and ``NOP`` are legal inside and outside a pass.

A fence inside a pass waits for the pass to end. The fences of a pass are then written in ring order with the pass's status. A pass holds up to 16 ``FENCE`` commands. The 17th ``FENCE`` inside one pass is a command error: it aborts the pass and sets ``RING_HALT`` with ``RING_RPTR`` at that ``FENCE``, and the 16 fences before it are written after the pass end with status 1. ``BEGIN_PASS`` waits until every fence before it has been written, so those fences never count against the 16 of its pass. A ``FENCE`` in the skipped rest of an aborted pass is skipped like the other commands there. It is not written and does not count. A ``FENCE`` outside a pass never causes the error.

Every command behind ``END_PASS`` waits until that pass has ended, and a signature pass ends only after its record is written. A ``SIGNATURE`` behind the ``END_PASS`` of a pass that is still rendering therefore runs after that pass has ended and written its record with the configuration it began with, and an error in any command behind ``END_PASS`` cannot abort the pass before it.

Draw state
~~~~~~~~~~

The draw state is eight words, set by ``SET_STATE`` and used by every later ``DRAW``. The state is part of the command processor and survives passes. Reset clears all eight words to zero, and a ``DRAW`` before any ``SET_STATE`` since reset uses that state. It is a legal state that renders: solid fill without culling, one sample at offset (0, 0) in the pixel, Gouraud bypass with no attributes, aliased lines, the smallest points, and depth, stencil, clip rectangles, blending and logic operations off. Its ``color_mask`` of 0 writes no channel, so such a draw leaves the target as the clear or load made it.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - 1:0
     - ``fill``: 0 solid, 1 conservative, 2 outline, for triangles. Lines and points ignore it.
   * - 0
     - 3:2
     - ``cull``: 0 none, 1 back faces, 2 front faces
   * - 0
     - 4
     - ``front_cw``: front faces have negative ``area2`` (see spec) instead of positive
   * - 0
     - 5
     - ``msaa4``: 4 samples, else 1 sample
   * - 0
     - 6
     - ``shade_ext``: external shading, else Gouraud bypass
   * - 0
     - 7
     - ``centroid``: evaluate color and attributes at the centroid sample
   * - 0
     - 8
     - ``late_z``: depth and stencil after shading
   * - 0
     - 10:9
     - ``line_mode``: 0 aliased, 1 wide, 2 anti-aliased
   * - 0
     - 14:11
     - ``attr_count``: 0 to 8 attributes per vertex
   * - 0
     - 15
     - ``stipple_en``
   * - 0
     - 31:16
     - ``stipple_pattern``
   * - 1
     - 15:0
     - ``line_width`` in 1/16 pixel (wide and anti-aliased lines)
   * - 1
     - 31:16
     - ``point_size`` in 1/16 pixel
   * - 2
     - 7:0
     - ``stipple_factor`` minus one
   * - 2
     - 15:8
     - ``clip_en``: clip rectangle enables
   * - 2
     - 23:16
     - ``clip_excl``: exclusive rectangles, else inclusive
   * - 3
     - 31:0
     - sample position ``s`` in bits ``8s+7:8s``: x in the low nibble, y in the high nibble, 1/16 pixel
   * - 4
     - 0, 3:1, 4
     - ``depth_en``, ``depth_func``, ``depth_write``
   * - 4
     - 5, 8:6
     - ``stencil_en``, ``stencil_func``
   * - 4
     - 11:9, 14:12, 17:15
     - ``stencil_sfail``, ``stencil_zfail``, ``stencil_zpass``
   * - 4
     - 25:18
     - ``stencil_ref``
   * - 5
     - 7:0, 15:8
     - ``stencil_read_mask``, ``stencil_write_mask``
   * - 5
     - 19:16
     - ``color_mask``: bit 0 R to bit 3 A
   * - 5
     - 20, 24:21
     - ``logic_en``, ``logic_op``
   * - 6
     - 0
     - ``blend_en``
   * - 6
     - 4:1, 8:5
     - ``blend_src_rgb``, ``blend_dst_rgb``
   * - 6
     - 12:9, 16:13
     - ``blend_src_a``, ``blend_dst_a``
   * - 6
     - 19:17, 22:20
     - ``blend_eq_rgb``, ``blend_eq_a``
   * - 7
     - 31:0
     - ``blend_const``, RGBA8

Compare functions: 0 never, 1 less, 2 equal, 3 less or equal, 4 greater, 5 not equal, 6 greater or equal, 7 always. Stencil operations: 0 keep, 1 zero, 2 replace, 3 increment and clamp, 4 decrement and clamp, 5 invert, 6 increment and wrap, 7 decrement and wrap. Blend factors: 0 zero, 1 one, 2 source color, 3 one minus source color, 4 destination color, 5 one minus destination color, 6 source alpha, 7 one minus source alpha, 8 destination alpha, 9 one minus destination alpha, 10 constant, 11 one minus constant, 12 source alpha saturate. Blend equations: 0 add, 1 subtract (source minus destination), 2 reverse subtract, 3 minimum, 4 maximum. Logic operations use the usual 4-bit code in which bit ``2*s + d`` of ``logic_op`` is the result for source bit ``s`` and destination bit ``d`` (0 clear, 3 copy inverted, 5 invert, 8 and, 12 copy, 14 or, 6 xor, 15 set).

Pass layout
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - word
     - field
   * - 1
     - target base, 64-byte aligned
   * - 2
     - bits 15:0 target stride in bytes, a multiple of 64
   * - 3
     - bits 12:0 target width, bits 28:16 target height, 1 to 4096 pixels each
   * - 4
     - bin table base, 64-byte aligned
   * - 5
     - pool base, 64-byte aligned
   * - 6
     - pool end (exclusive), 64-byte aligned
   * - 7
     - clear color, RGBA8
   * - 8
     - bits 23:0 clear depth, bits 31:24 clear stencil
   * - 9
     - bit 0 color load (load the target into each tile instead of clearing it), bit 1 store (write tiles back), bit 2 ``hiz``: hierarchical depth (``spec.rst``)
   * - 10 + 2r
     - clip rectangle ``r``: bits 12:0 x0, bits 28:16 y0 (inclusive)
   * - 11 + 2r
     - clip rectangle ``r``: bits 12:0 x1, bits 28:16 y1 (exclusive)

The bin table needs 64 bytes per tile. The pool holds setup records from its base upward and overflow bin blocks from its end downward.

Signature configuration
~~~~~~~~~~~~~~~~~~~~~~~

A display monitor checks parts of a frame through region signatures. A region is a pixel rectangle, and its signature is a CRC-32 of the bytes that the tile store writes for it, as ``spec.rst`` defines. ``SIGNATURE`` sets up to eight regions, and each later pass with a region enabled computes their signatures, compares them with expected values and writes them to memory in a record.

.. list-table::
   :header-rows: 1

   * - word
     - field
   * - 1
     - record base, 64-byte aligned
   * - 2
     - bits 8:0 slot count N, a power of two from 1 to 256, bits 23:16 region enable mask, bits 31:24 compare enable mask, bits 15:9 ignored
   * - 3 + 2r
     - region ``r``: bits 12:0 x0, bits 28:16 y0 (inclusive), bits 15:13 and 31:29 ignored
   * - 4 + 2r
     - region ``r``: bits 12:0 x1, bits 28:16 y1 (exclusive), bits 15:13 and 31:29 ignored
   * - 19 + r
     - expected signature of region ``r``
   * - 27
     - reserved, ignored

The configuration applies to every pass that begins after it, until the next ``SIGNATURE``. ``BEGIN_PASS`` copies all of it, together with the pass's record slot, so nothing changes a pass once it has begun. A compare bit takes effect only where its region is enabled. Regions are clipped to the target of each pass.

The records of a configuration go to slots in turn. Record n, counted from 0 at the ``SIGNATURE``, is written to ``base + 64 * (n mod N)``. Every record written counts, so every signature pass takes the next slot, whatever its status and whether or not its record write gets an error response. A pass with no region enabled takes no slot.

A ``SIGNATURE`` that is cut off before its last beat, by a ring read error or by a restart of the ring through ``RING_RPTR``, leaves no region enabled and n at 0. The rest of its configuration may be partly rewritten, and no pass uses it until a complete ``SIGNATURE`` has been taken.

Vertex format
~~~~~~~~~~~~~

A vertex is ``4 + attr_count`` words at ``vertex base + n * stride``: word 0 x and word 1 y as signed integers in 1/256 pixel (16.8 fixed point, sign-extended to 32 bits), word 2 z in bits 23:0 as unsigned normalized and the edge flag in bit 31, word 3 1/w as binary32, words 4 onward the attributes as binary32. In Gouraud bypass attributes 0 to 3 are the red, green, blue and alpha of the vertex in [0, 1], and a channel whose attribute lies at or past ``attr_count`` is 0, since only ``attr_count`` attributes are read. Indices are little-endian 16- or 32-bit unsigned numbers at ``index base + n * size``.

Memory formats written by the block
-----------------------------------

Render target
~~~~~~~~~~~~~

RGBA8, pixel (x, y) at ``base + y*stride + 4*x``, red in the lowest byte. Only pixels inside the target width and height are written. Depth and stencil are never stored.

Signature record
~~~~~~~~~~~~~~~~

A signature pass writes 64 bytes at its slot address (above) in one INCR burst of four beats with write ID 1.

.. list-table::
   :header-rows: 1

   * - word
     - content
   * - 0
     - pass number
   * - 1
     - status word (below)
   * - 2 + r
     - signature of region ``r``
   * - 10 to 14
     - zero
   * - 15
     - pass number again

.. list-table::
   :header-rows: 1

   * - bits of word 1
     - field
   * - 7:0
     - mismatch mask, bit ``r`` for region ``r``
   * - 15:8
     - region enables of the pass
   * - 23:16
     - compare enables of the pass, taken only where the region is enabled
   * - 26:24
     - pass status code, as in the fence record
   * - 31
     - valid
   * - others
     - zero

The pass number is the value that ``PASS_COUNT`` takes when the pass ends, 1 for the first pass after reset. It stands at both ends of the record, so a reader that finds two different numbers has caught a record in the middle of its write.

A record is valid when its pass completed (status 0) with store on. Word ``2 + r`` of a valid record holds the signature of region ``r`` if the region is enabled, and 0 otherwise. Mismatch bit ``r`` is set when the record is valid, region ``r`` is enabled and compared, and its signature differs from the expected value. A record that is not valid has every signature word and every mismatch bit zero: a completed pass with store off writes status 0, and an aborted pass its abort status.

Fence record
~~~~~~~~~~~~

16 bytes at the fence address: word 0 the fence value, word 1 the pass status (0 completed, 1 command error, 2 bus error, 3 host abort, 4 time limit, 5 ring error), word 2 ``LAST_TILE``, word 3 the count of sequence numbers used in the pass, whether or not a record was binned to any tile. In a completed pass every sequence number has its record in memory. In a pass that stopped in its geometry phase, the records still in setup at the stop take sequence numbers but may not be written, so word 3 can exceed the records written. A fence outside any pass writes the status and values of the last pass (status 0 before the first pass after reset).

Bin lists and records
~~~~~~~~~~~~~~~~~~~~~

The first bin block of tile ``t`` (row-major, ``t = ty * tiles_x + tx``) is at ``bin_base + 64*t``. A block holds 15 entries in words 0 to 14 and a link in word 15: the address of the next block in 64-byte units, valid only when the block is full and the list goes on. An entry is ``len << 28 | addr16``: the record address in 16-byte units and its length in beats. Entries of a tile are in primitive order. Overflow blocks are allocated downward from the pool end. Setup records are allocated upward from the pool base, contiguous except that no record straddles a 4 KB page. The record format is given in ``spec.rst``. These regions are scratch: their contents after a pass are not part of the result, except that every entry written is reachable from its tile's first block, in order.

The scheduler reads each record by its entry alone. It reads ``len`` beats from ``addr16`` and takes them as the whole record, whatever the header's length field holds. These rules matter only where a store has overwritten an entry, a link or a record (overlapping buffers, above), and there they keep the damage to the primitives of that tile:

* A length below 3 is read as 3 and one above 14 as 14.
* A record that would cross a 4 KB page is read from the last ``len`` beats of its page instead.
* The list walk keeps the tile's first block, and then the block it reaches after 1, 2, 4 and so on further links. A link to the kept block is followed to the tile's tail block instead, so a cycle of links ends the list.

When the records and blocks would meet, the pool is exhausted: the binner stalls with ``POOL_STALL`` set and raises the pool interrupt. The host either writes ``POOL_EXT_BASE`` and ``POOL_EXT_END`` and then ``POOL_EXT_ARM``, after which allocation continues in the extension region in the same way, or aborts.

Pass sequence
-------------

``BEGIN_PASS`` takes the layout, the time limit and the signature configuration, and starts the geometry phase. Each ``DRAW`` is assembled, set up and binned. ``END_PASS`` ends the geometry phase once every binner write has its response. The render phase then renders every tile of the target in row-major order: clear (or load), the tile's primitives in order, then store unless store is off. The render phase ends when every store has its write response, or with store off when the last tile has rendered. A pass with no region enabled ends there, once no write error response is pending (Abort).

A signature pass then writes its record and ends when the record's write response reaches the command processor, at most 60 cycles after its render phase with the nominal memory (``spec.rst``, Render phase). Until then ``STATUS`` keeps ``PASS_ACTIVE`` and the phase of the pass. When any pass ends, ``PASS_ACTIVE`` clears, and one cycle later ``PASS_COUNT`` increments, the pass-end interrupt is set and ``HIZ_DROPPED`` takes the pass's count of dropped blocks. A signature pass updates the signature registers at the same edge as ``PASS_COUNT``:

* ``SIG_STATUS`` takes the record's status word, with bit 30 set if the record's write got an error response.
* The pass number and signatures become those that the next read of ``SIG_STATUS`` latches.
* ``SIG_MISMATCH`` takes the OR of its bits and the pass's mismatch mask. If the mask is not zero, the signature-mismatch interrupt is set, and ``SIG_FIRST`` takes the pass number when no bit of ``SIG_MISMATCH`` was set before.

A pass with no region enabled writes no record and leaves the signature registers as they were. ``HIZ_DROPPED`` changes at every pass end. Its count starts at 0 at ``BEGIN_PASS`` and takes one for every block that the rasterizer drops, so a completed pass with ``hiz`` clear gives bit 31 set and a count of 0. A ``FENCE`` behind a pass or inside it writes its record only after the pass has ended, and then sets the fence interrupt.

With the nominal memory and no abort, a pass ends as below. Cycles are counted from the B handshake of the pass's last tile-store response on ``m_axi`` (cycle 0). A handshake or a register change is counted in the cycle that ends with its clock edge, and a level from the first cycle in which it holds.

.. list-table::
   :header-rows: 1

   * - event
     - signature pass
     - other pass
   * - the end of the render phase (render done) reaches the command processor, and a signature pass fixes its status
     - 6
     - 6
   * - AW handshake of the record
     - 10
     -
   * - B handshake of the record
     - 55
     -
   * - the pass ends at the command processor, for a signature pass at its record's response
     - 57
     - 7
   * - ``STATUS.PASS_ACTIVE`` reads 0
     - 58
     - 8
   * - ``PASS_COUNT``, bits 5 and 6 of ``IRQ_STATUS``, ``HIZ_DROPPED`` and the signature registers change (the pass-end edge)
     - 58
     - 8
   * - ``irq_o`` is high, with bit 5 enabled
     - 60
     - 10
   * - after an error response to the record, bit 2 of ``IRQ_STATUS``, ``ERR_ADDR`` and ``ERR_INFO`` change
     - 60
     -

An error response (SLVERR or DECERR) to the record write sets the bus-error interrupt, and ``ERR_ADDR`` and ``ERR_INFO`` take the record's address and 0x1A (status 2, write, client 1) under their first-error rule. They come through the memory arbiter's report of bus errors and change two cycles after the pass-end edge (table above), while bit 30 of ``SIG_STATUS`` is set at the pass-end edge itself. The error does not abort the pass, and the record is not written again. The pass keeps its status, which a fence behind it reports.

An error response to a fence write is reported in the same way. The bus-error interrupt is set, and ``ERR_ADDR`` and ``ERR_INFO`` take the fence address and 0x1A under their first-error rule. They change three cycles after the response reaches the command processor, as for the record, or later while the arbiter reports read errors. A fence error never aborts a pass. Until the error of a fence or record write has been reported, no pass starts, no further fence is written and ``STATUS.IDLE`` reads 0, so the report falls between passes whatever the delay of the response.

Abort
-----

A pass is aborted by a host write of ``CTRL.ABORT``, a bus error response, a command error, a ring read error, or the render-time limit (counted in cycles from ``BEGIN_PASS``). On abort no new memory reads, records or tiles are started, every burst in flight completes, and every quad already sent on ``sh_out`` is still taken back on ``sh_ret``. Tiles not yet stored are not stored, except that a store already started completes. A tile that the scheduler began before the abort reached it still passes through the render units, so its window can open after the abort's register write, and it ends without a store. The tile-state table is swept. After a host abort, bus error or time limit the command processor skips ring commands up to and including the aborted pass's ``END_PASS`` and continues with the next command. After a command error or a ring read error it stops parsing, sets ``RING_HALT`` with ``RING_RPTR`` at the failing command, and resumes only when the host writes ``RING_RPTR``. In both cases the next ``FENCE`` reports the abort status. An abort outside a pass is ignored. ``CNT_CULL`` and ``CNT_REJECT`` count only the primitives that setup took before the abort, so after an abort in the geometry phase each lies between its value before the pass and the value the whole pass would give.

The command after a skipped ``END_PASS`` waits at its header until the aborted pass has ended, which for a signature pass is after its record has been written. It and the commands after it are then taken as commands outside a pass:

* ``BEGIN_PASS`` starts the next pass.
* ``FENCE`` writes its record after the pass end and reports the abort status.
* ``NOP`` retires.
* ``SET_STATE`` and ``DRAW`` are command errors.
* ``SIGNATURE`` takes effect for the passes after it.

A pass completes only when render done has reached the command processor and no write error response is pending in the memory arbiter. The arbiter can hold a write error back behind read errors that it reports in consecutive cycles, so the error response to the last store burst of a pass can come after render done. It still aborts the pass with a bus error: the fence reports status 2, and a signature pass writes its record with valid clear. The record's own write error cannot abort its pass, because the status is fixed before the record is written.

An aborted pass leaves bit 31 of ``HIZ_DROPPED`` clear. Its count then holds the blocks dropped before the pass ended, which depends on how far the rasterizer got.

An aborted signature pass writes its record once the units are idle, with valid clear and its abort status, and then ends as in the pass sequence. This holds for an abort in the geometry phase as well.

The status of a signature pass is fixed when render done reaches the command processor with no write error pending, unless an abort has fixed it before (see the timing in Pass sequence). The record carries that status, and from then on:

* a host abort has no effect,
* the time limit no longer fires, so it sets neither interrupt bit 4 nor ``ERR_ADDR`` and ``ERR_INFO``,
* a bus error (of the record write) sets interrupt bit 2 and ``ERR_ADDR`` and ``ERR_INFO`` under their first-error rule, and changes neither the status nor what the command processor skips,
* a ring read error is reported only when the command processor reaches its command, after the pass has ended.

A write of ``CTRL.ABORT`` therefore aborts a signature pass with store on, and no write error pending, only when the later of its AW and W handshakes on ``s_axil`` comes at most 3 cycles after the B handshake of the pass's last tile-store response on ``m_axi``. A write whose later handshake comes 4 or more cycles after it is ignored.

Reset
-----

Reset clears every register to its reset value (zero except ``ID`` and ``VERSION``), empties every queue and abandons AXI transactions in flight. It also clears the signature configuration, so that no region is enabled until the next ``SIGNATURE``, and the signature read latch. A reset in mid-pass writes no record for that pass and leaves ``HIZ_DROPPED`` at 0. If it falls within the record's own burst, the burst is abandoned like any other, and the slot can be left with different pass numbers in words 0 and 15. The memory, the AXI4-Lite manager and the shading stage must be reset together with the block. The first access on any port in the first cycle after reset ends is accepted normally.
