Stord-CDC interface specification
=================================

Stord-CDC takes sixteen byte streams on an AXI4-Stream port, cuts each stream
into content-defined chunks of 2 to 64 KiB, hashes every chunk with SHA-256,
looks the digest up in a dedup index held in memory behind an AXI4 master port,
and sends one record per chunk on a second AXI4-Stream port. Software
configures the block and reads its counters over APB4. This document specifies
everything visible at those ports, fully enough to verify the block from it.

Two builds are shipped. The Rabin build cuts on a 64-byte window fingerprint
over a fixed polynomial. The Gear build cuts on a 64-bit Gear hash with a table
that software loads. Everything else is the same in both builds.

Clock and reset
---------------

The block has one clock, ``clk``, with a target of 575 MHz, and one active-low
asynchronous reset, ``rst_n``. The reset is released inside the block through a
two-stage synchronizer, so the logic leaves reset on the second rising edge of
``clk`` after ``rst_n`` goes high.

While ``rst_n`` is low and until the synchronized release, ``s_axis_tready``,
``pready`` and every valid output (``m_axis_tvalid``, ``m_axi_arvalid``,
``m_axi_awvalid``, ``m_axi_wvalid``) are low, and ``m_axi_rready``,
``m_axi_bready`` and ``irq`` are low too. No port accepts a transfer while the
logic behind it is in reset. ``pready``, ``m_axi_rready`` and ``m_axi_bready``
are registers that rise one cycle after the release, on the third rising edge.

Reset applies to the whole block and its AXI peers together. Every register
returns to its reset value, every stream is closed, every record and index
operation in flight is lost, and the contents of the internal RAMs are
undefined. Nothing in the block depends on them. The index in memory is not
reset with the block. A reset while the block is running can leave entries in
memory whose NEW record was never delivered, and buckets linked from the free
list. After such a reset, software must clear the index, or rebuild it from the
records it received, and then set LOCATOR_NEXT and the free list to match,
before it sets CTRL.ENABLE.

An APB transfer whose setup phase falls before the synchronized release (while
``rst_n`` is low, or in the two cycles that end on the first and second rising
edges after it rises) is not a valid transfer, and neither is one whose access
phase is open when ``rst_n`` falls, because reset clears the decode of its
setup phase. The access phase of either waits for ``pready`` and is completed
with PSLVERR and no effect. A transfer whose setup phase falls in the first
cycle after the release, the one that ends on the third rising edge, completes
in its first access phase and sees every register at its reset value (STATUS
reads 0x00000001), so a configuration write there is accepted.

After reset, CTRL.ENABLE is 0 and ``s_axis_tready`` stays low, so a beat
presented in the first cycle after reset waits until software has loaded the
configuration (the Gear table is undefined after reset) and set CTRL.ENABLE.

Ports
-----

.. list-table:: Clock, reset and interrupt
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``irq``
     - out
     - 1
     - level interrupt, high while any enabled IRQ_STATUS bit is set

.. list-table:: Data input, AXI4-Stream slave
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_axis_tdata``
     - in
     - 64
     - byte lane i in bits 8i+7:8i, lane 0 first in stream order
   * - ``s_axis_tkeep``
     - in
     - 8
     - lane i holds a stream byte when bit i is set, and any pattern is legal,
       including sparse and all-zero
   * - ``s_axis_tid``
     - in
     - 4
     - stream number
   * - ``s_axis_tlast``
     - in
     - 1
     - last beat of a stream instance
   * - ``s_axis_tvalid``
     - in
     - 1
     - beat valid
   * - ``s_axis_tready``
     - out
     - 1
     - beat accepted when high with ``s_axis_tvalid``

.. list-table:: Records, AXI4-Stream master
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_axis_tdata``
     - out
     - 64
     - record beat
   * - ``m_axis_tid``
     - out
     - 4
     - stream of the record
   * - ``m_axis_tlast``
     - out
     - 1
     - high on the eighth beat of a record
   * - ``m_axis_tvalid``
     - out
     - 1
     - beat valid
   * - ``m_axis_tready``
     - in
     - 1
     - beat taken

.. list-table:: Index memory, AXI4 master
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_axi_araddr``, ``m_axi_awaddr``
     - out
     - 48
     - byte address
   * - ``m_axi_arid``
     - out
     - 4
     - read ID, 0 to 15
   * - ``m_axi_awid``
     - out
     - 4
     - write-back entry, 0 to 15
   * - ``m_axi_arlen``, ``m_axi_awlen``
     - out
     - 8
     - 7 for a bucket, 0 for a link write
   * - ``m_axi_arsize``, ``m_axi_awsize``
     - out
     - 3
     - always 4 (16 bytes)
   * - ``m_axi_arburst``, ``m_axi_awburst``
     - out
     - 2
     - always INCR
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1
     - read address handshake
   * - ``m_axi_rdata``
     - in
     - 128
     - read data, byte lane i in bits 8i+7:8i
   * - ``m_axi_rid``, ``m_axi_rresp``, ``m_axi_rlast``
     - in
     - 4, 2, 1
     - read response
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1
     - read data handshake
   * - ``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``
     - out
     - 128, 16, 1
     - write data
   * - ``m_axi_awvalid``, ``m_axi_awready``, ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1
     - write address and data handshakes
   * - ``m_axi_bid``, ``m_axi_bresp``
     - in
     - 4, 2
     - write response
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1
     - write response handshake

.. list-table:: Registers, APB4 slave
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``paddr``
     - in
     - 12
     - byte address, registers are 32 bits wide at multiples of 4
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``pwdata``, ``pstrb``
     - in
     - 32, 4
     - write data and strobes
   * - ``pprot``
     - in
     - 3
     - ignored
   * - ``prdata``
     - out
     - 32
     - read data
   * - ``pready``
     - out
     - 1
     - high in every access phase, low in reset and in the cycle after it
   * - ``pslverr``
     - out
     - 1
     - error response, see the register map

Data input
----------

A stream is identified by TID. A stream instance starts with the first beat
accepted for that TID after reset, after the previous instance's TLAST, or after
RELEASE. It ends with the beat that has TLAST set. Offsets count bytes from 0 at
the first kept byte of the instance.

Only kept bytes belong to the stream. They are taken in lane order, so a beat
with TKEEP 8'b1010_0001 contributes lanes 0, 5 and 7 in that order. A beat with
no kept bytes is legal and contributes nothing. When it carries TLAST it ends
the instance, so an instance may have no bytes at all. The chunk boundaries
depend only on the byte sequence of each instance, never on how it was split
into beats, which lanes were kept, or how streams were interleaved.

``s_axis_tready`` is low while CTRL.ENABLE is clear. While it is set,
accepted beats pass through an input buffer of two beats. When the stream of
the beat at the head of that buffer has no room in its queue, the buffer fills
and ``s_axis_tready`` falls. Because AXI4-Stream cannot reorder, such a beat
blocks the port for every stream until its queue drains. TREADY does not depend
on the beat being presented. Each stream can absorb bursts of up to 8 beats
while it waits for the chunker.

Clearing CTRL.ENABLE stops input. Work already accepted drains normally.

Chunking rules
--------------

For the byte at position n of an instance, c is the length of the current chunk
including that byte. The chunker cuts after the byte when

* c equals MAX_SIZE, or
* c is at least MIN_SIZE and ``(hash_n & mask) == 0``, where mask is
  MASK_STRICT while c is below AVG_SIZE and MASK_LOOSE from c equal to AVG_SIZE
  on.

A cut on a matching byte has reason MATCH, even when c is also MAX_SIZE.
Otherwise a cut at MAX_SIZE has reason MAX. TLAST closes the bytes left after the
last cut as one chunk with reason END, which may be shorter than MIN_SIZE. When
no byte is left, no END chunk is produced. The sizes must satisfy
2048 <= MIN_SIZE <= AVG_SIZE <= MAX_SIZE <= 65536.

The hash starts from zero at the first byte of every instance and rolls over
every byte of it, cuts included. Its value at a byte depends only on the 64
bytes ending there.

Rabin build
~~~~~~~~~~~

The fingerprint is the 63-bit polynomial

``F_n = sum(b[n-i](x) * x^(8i), i = 0..63) mod P(x)``

over GF(2), where bit j of a byte is the coefficient of x^j and bytes before the
start of the instance are zero. P is the irreducible polynomial of degree 63
with the value 0xBFE6B8A5BF378D83 (bit k is the coefficient of x^k). It is
fixed in ``rtl/include/sd_rabin_poly.vh``. The rolling form is
``F_n = (F_(n-1) * x^8 + b_n + b_(n-64) * x^512) mod P``. A match tests
``hash_n = F_n``, so bit 63 of a mask never matches a one.

Example: an instance that starts with the byte 0x80 followed by seven zero
bytes has F_7 = x^63 mod P = 0x3FE6B8A5BF378D83. The first nine bytes of
"abcdefghi" give F_8 = 0x54C2E5371289B5D8. Before the eighth byte no reduction
happens, so F_n is the bytes read as a big-endian number (F_2 of "abc" is
0x616263).

Gear build
~~~~~~~~~~

The hash is ``H_n = (H_(n-1) << 1) + G[b_n] mod 2^64`` with H = 0 before the
first byte, and ``hash_n = H_n``. G is a table of 256 words of 64 bits that
software writes through the Gear window. Because every byte is shifted out
after 64 steps, H_n depends only on the last 64 bytes. For example, with
G[0x61] = 1 and G[0x62] = 2, the bytes "ab" give H_1 = (1 << 1) + 2 = 4.

Masks select hash bits. A mask with k bits set matches with probability 2^-k
on random data. The reset values select bits 62 to 48 (strict) and 62 to 52
(loose), which use high bits, because the low bits of the Gear hash depend only
on the last few bytes.

Matching a deployed chunker
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Boundaries must agree with those of the software chunker whose chunks are
already stored. The rules above are fixed in the RTL, and three things tie them
to a particular chunker:

* Rabin build: the polynomial. It is the constant ``POLY`` in
  ``rtl/include/gen_sd_rabin.py``, which checks that it is irreducible of degree
  63 and writes ``rtl/include/sd_rabin_poly.vh``. The reference model holds
  the same value (``RABIN_POLY`` in ``dv/model/sd_model.c``), and
  ``make test-model`` fails when the two differ.
* Gear build: the 256-word table, loaded through the Gear window.
* Both builds: MIN_SIZE, AVG_SIZE, MAX_SIZE, MASK_STRICT and MASK_LOOSE, written
  as configuration registers.

To check a setting, the integrator takes a data file, the registers the block
will be given and the cut list that the deployed chunker produced for that file,
and runs::

   make cutcheck BUILD_KIND=rabin CONFIG=deployed.cfg DATA=sample.bin CUTS=sample.cuts

The reference model chunks the data file as one stream instance closed by TLAST
and compares its chunk ends with the list. The target prints the first
difference and fails on any difference, on a missing or unreadable input, on a
line that it cannot parse and on sizes that the registers would refuse. When it
passes, the block cuts that file as the deployed chunker did. When it fails
with the right polynomial or table, the deployed chunker follows different rules
(for example another start state or match test), and those are fixed in the
RTL.

.. list-table:: Input files of make cutcheck
   :header-rows: 1
   :widths: 12 88

   * - File
     - Format
   * - ``DATA``
     - the stream's bytes, read as a binary file
   * - ``CONFIG``
     - text, one ``NAME value`` pair a line for MIN_SIZE, AVG_SIZE, MAX_SIZE,
       MASK_STRICT and MASK_LOOSE, each exactly once, and in the Gear build
       ``GEAR_TABLE path`` (relative to the settings file). Values are decimal
       or ``0x`` hexadecimal.
   * - Gear table
     - text, 256 words of 64 bits, entry 0 first, one a line
   * - ``CUTS``
     - text, the end offset of every chunk in increasing order, one decimal
       number a line. The end offset is the offset just after the chunk's last
       byte, so the last line is the file length.

In every text file, ``#`` starts a comment and blank lines are ignored. For
example, three chunks of 4000, 2500 and 100 bytes give the list 4000, 6500,
6600. ``make test`` runs the target on a case in ``dv/tests/cases/cutcheck``
for each build. Its cut lists were written by a separate chunker in Python
that follows the rules of this section.

Records
-------

Every chunk gives one record. Records of one stream leave in cut order, and
the order of records of different streams is free. Two marker records have
length 0: END follows the last chunk of an instance, and ABORT follows the last
surviving chunk of an aborted instance. An instance with no bytes has no chunk
and gives an END record alone, with an instance length of 0.

A record is eight beats on ``m_axis``, beat 0 first, with TLAST on beat 7 and TID
set to the stream on every beat. No beat of another record is sent between
them. Fields not listed are 0.

.. list-table:: Record beats
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 1:0
     - kind: 0 CHUNK, 1 END, 2 ABORT
   * - 0
     - 3:2
     - reason: 1 MATCH, 2 MAX, 3 END, 0 for markers
   * - 0
     - 6:4
     - result: 0 NEW, 1 DUPLICATE, 2 READ_ERROR, 3 WRITE_ERROR, 4
       CHAIN_ERROR, 0 for markers
   * - 0
     - 11:8
     - stream
   * - 0
     - 23:16
     - ABORT: number of stream instances squashed, otherwise 0
   * - 0
     - 63:32
     - chunk length in bytes, 0 for markers
   * - 1
     - 47:0
     - CHUNK: offset of the chunk's first byte. END: length of the
       instance. ABORT: offset just after the last chunk that survived, 0 if
       none, and with a count of 2 or more within the oldest instance
       squashed
   * - 2
     - 63:0
     - locator for NEW, DUPLICATE and WRITE_ERROR, otherwise 0
   * - 3 to 6
     - 63:0
     - SHA-256 digest, digest byte 8(b-3)+i in bits 8i+7:8i of beat b (digest
       byte 0 is the first byte of the standard output); 0 for markers
   * - 7
     - 63:0
     - 0

The result says what the index did with the digest.

.. list-table:: Results
   :header-rows: 1

   * - Result
     - Meaning
     - Locator
   * - NEW
     - the digest was not in the index and has been inserted; the host must
       store the chunk under the locator
     - assigned now
   * - DUPLICATE
     - the digest is in the index, or was merged with an equal digest in flight
     - stored one
   * - READ_ERROR
     - a bucket read returned a response other than OKAY
     - 0
   * - WRITE_ERROR
     - a write returned a response other than OKAY; the entry may or may not be
       in memory, so the host must store the chunk under the locator as for NEW
     - assigned now, never reused
   * - CHAIN_ERROR
     - the bucket chain would exceed CHAIN_LIMIT buckets
     - 0

Index
-----

Buckets
~~~~~~~

The index is an array of 2^BUCKETS buckets of 128 bytes starting at
INDEX_BASE, plus overflow buckets that software hands to the block through the
free list. The home bucket of a digest is
``INDEX_BASE + index * 128``, where index is the top BUCKETS bits of digest
bytes 0 to 7 read as a big-endian number (index 0 when BUCKETS is 0). Bucket
addresses are computed modulo 2^48.

.. list-table:: Bucket layout, little-endian
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 31, 32 to 63, 64 to 95
     - digests of entries 0, 1 and 2 in SHA-256 output order
   * - 96 to 103, 104 to 111, 112 to 119
     - locators of entries 0, 1 and 2
   * - 120 to 127
     - control word

.. list-table:: Control word
   :header-rows: 1

   * - Bits
     - Field
   * - 1:0
     - number of valid entries, 0 to 3; entries fill in order 0, 1, 2
   * - 6:2
     - 0
   * - 47:7
     - address of the overflow bucket, bits 47:7 (its bits 6:0 are 0), or 0
       for none
   * - 63:48
     - 0

Bits 6:2 and 63:48 of the control word are reserved. The block ignores them
when it reads a bucket and writes them as 0 in every control word it writes,
on an insert, a spill and a link alike, so software should write them as 0
too.

A chain is the home bucket and the overflow buckets linked from it. Its length
counts buckets, the home bucket included. Software initializes the array with
all-zero buckets.

Lookup, insert and spill
~~~~~~~~~~~~~~~~~~~~~~~~

A probe reads the home bucket and compares the digest with its valid entries.
On a hit the result is DUPLICATE with the stored locator. On a miss it follows
the overflow address while there is one. When a further bucket would make the
chain longer than CHAIN_LIMIT, the probe stops with CHAIN_ERROR.

At the end of the chain a miss inserts:

* When the last bucket has a free entry, the digest and the locator are written
  into it and the count is incremented, in one write burst.
* When the last bucket is full and the chain already has CHAIN_LIMIT buckets,
  the result is CHAIN_ERROR. No free bucket is taken, nothing is written and no
  locator is used.
* Otherwise the probe spills. It takes a bucket from the free list, writes it
  whole with the digest and locator in entry 0, zeros in entries 1 and 2,
  count 1 and no overflow, waits for that write's response, and then writes
  the new bucket's address into the control word of the old bucket. If the
  free list is empty, the probe waits (IRQ_STATUS.FREE_EMPTY), while other
  probes continue, until software pushes a bucket. When several spills wait,
  which of them takes the next bucket pushed is free.

The locator of an insert is the value of LOCATOR_NEXT, which then counts up by
one. A locator is used for exactly one insert attempt, and chunks merged with
that attempt report the same locator.

When a write of an insert or spill returns an error, the result is WRITE_ERROR.
If the failed write is the new bucket of a spill, no link is written and the
bucket taken from the free list is not returned to it. If the failed write is
the link, the new bucket has been written but is not reachable. In both cases
software must reclaim the bucket itself. A failed insert may leave an entry in
memory, which a later probe then reports as DUPLICATE with the same locator.
Each distinct digest is reported NEW exactly once per index, provided no write
error occurs.

Memory transactions
~~~~~~~~~~~~~~~~~~~

Up to 24 digests are in lookup at a time, and up to 16 more wait for the writes
of their insert or spill. A digest merged with an equal one takes no place of
its own. Up to 16 bucket reads and up to 16 writes are outstanding. A bucket
read is one burst of 8 beats of 16 bytes. Its ARID is one of 16 read IDs and
names that read and nothing else. An ID is taken when its read is presented on
AR and free again when the read's RLAST is accepted, and it can be presented
with the next read in the following cycle. No two outstanding reads carry the
same ARID. The reads of one lookup that follows a chain may use different IDs.
Responses to different IDs may return in any order, and their beats may
interleave. An insert is one burst of 8 beats with strobes on the entry's digest
and locator and on the control word. A spill writes the new bucket as a burst of
8 beats with all strobes set, and the link as a single beat at bucket address +
112 with strobes on bytes 8 to 15 (the control word). AWID is the write-back
entry (0 to 15), which has one write outstanding at a time, so no two
outstanding writes carry the same AWID. The W beats of a burst are never
presented before its AW, but they do not wait for AWREADY and can be presented
while AWVALID waits for it. Every read and write is issued only when its
response can be accepted, and ``m_axi_rready`` and ``m_axi_bready`` stay high
once they have risen after reset.

Collisions in flight
~~~~~~~~~~~~~~~~~~~~

A digest that equals one already in flight makes no memory access. It waits for
the first and reports DUPLICATE with the first one's locator, or the first one's
error result. Which of two equal digests that arrive together is NEW is free. A
digest is in flight until its last bucket read has returned with a hit, an
error or the chain limit, or until the last write response of its insert or
spill has returned. An equal digest that reaches the index in the cycle the
first one stops being in flight, or later, makes its own lookup. It counts in
PROBES and not in MERGED, and it gets the result of its own lookup. After a
WRITE_ERROR it is DUPLICATE with the failed write's locator if that entry
reached memory and can be found, and otherwise the digest is inserted again
under a new locator.

Probes of different digests with the same home bucket run strictly in the
order the digests reach the index. A later probe of a bucket reads it only after
every earlier write to it has completed, so it always sees the updated bucket.

Registers
---------

Registers are 32 bits wide. Offsets are in ``rtl/include/sd_regs.vh`` and in the
C header ``sd_regs.h``.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x53441000 or 0x53441001
     - bits 31:16 identify the block (0x5344), bits 15:12 and 11:8 give the
       release (1.0 reads 0x10), bit 0 is 1 in the Gear build
   * - 0x004
     - CTRL
     - RW
     - 0
     - bit 0 ENABLE
   * - 0x008
     - STATUS
     - RO
     - 0x00000001
     - bit 0 IDLE, bit 1 ENABLED, bits 31:16 OPEN (one bit per stream with an
       open instance)
   * - 0x00C
     - DROP
     - RO
     - 0
     - bits 15:0, streams in the drop state
   * - 0x010
     - ABORT
     - WO
     - 
     - bits 15:0, streams to abort
   * - 0x014
     - RELEASE
     - WO
     - 
     - bits 15:0, streams to take out of the drop state
   * - 0x018
     - IRQ_STATUS
     - RW1C
     - 0
     - bit 0 INDEX_ERROR, bit 1 CHAIN_ERROR, bit 2 FREE_EMPTY
   * - 0x01C
     - IRQ_ENABLE
     - RW
     - 0
     - one enable per IRQ_STATUS bit
   * - 0x020
     - MIN_SIZE
     - RW, config
     - 2048
     - bits 16:0, 2048 to 65536
   * - 0x024
     - AVG_SIZE
     - RW, config
     - 8192
     - bits 16:0, 2048 to 65536
   * - 0x028
     - MAX_SIZE
     - RW, config
     - 65536
     - bits 16:0, 2048 to 65536
   * - 0x030, 0x034
     - MASK_STRICT_LO, _HI
     - RW, config
     - 0x7FFF0000_00000000
     - mask below AVG_SIZE
   * - 0x038, 0x03C
     - MASK_LOOSE_LO, _HI
     - RW, config
     - 0x7FF00000_00000000
     - mask from AVG_SIZE on
   * - 0x040, 0x044
     - INDEX_BASE_LO, _HI
     - RW, config
     - 0
     - 48-bit base, LO bits 6:0 must be 0, HI bits 31:16 must be 0
   * - 0x048
     - BUCKETS
     - RW, config
     - 10
     - log2 of the number of home buckets, 0 to 32
   * - 0x04C
     - CHAIN_LIMIT
     - RW, config
     - 8
     - longest chain in buckets, 1 to 255
   * - 0x050, 0x054
     - LOCATOR_NEXT_LO, _HI
     - RW, config
     - 0
     - locator of the next insert, reads the live value
   * - 0x058
     - FREE_PUSH_LO
     - WO
     - 
     - bits 31:0 of a free bucket address, kept for every FREE_PUSH_HI write
       until the next FREE_PUSH_LO write or reset
   * - 0x05C
     - FREE_PUSH_HI
     - WO
     - 
     - bits 47:32 in bits 15:0, and the write pushes the address
   * - 0x060
     - FREE_LEVEL
     - RO
     - 0
     - addresses in the free list, 0 to 32
   * - 0x064
     - ABORT_FULL
     - RO
     - 0
     - bits 15:0, streams with four ABORT records outstanding, whose ABORT
       bit a write cannot set
   * - 0x070
     - GEAR_INDEX
     - RW, config
     - 0
     - bits 7:0, table entry for the next GEAR_DATA_HI write
   * - 0x074
     - GEAR_DATA_LO
     - WO, config
     - 
     - bits 31:0 of a table word, kept for every GEAR_DATA_HI write until the
       next GEAR_DATA_LO write or reset
   * - 0x078
     - GEAR_DATA_HI
     - WO, config
     - 
     - bits 63:32, and the write stores the word at GEAR_INDEX and
       increments GEAR_INDEX
   * - 0x100 + 8n
     - counter n, LO
     - RO
     - 0
     - bits 31:0; the read also captures bits 63:32
   * - 0x104 + 8n
     - counter n, HI
     - RO
     - 0
     - bits 63:32 as captured by the last LO read

The registers marked config are configuration. A write to them is accepted
only while CTRL.ENABLE is clear and STATUS.IDLE is set. At any other time it
gives PSLVERR and has no effect. The Gear window exists only in the Gear build.
In the Rabin build its three registers are unmapped.

PSLVERR is returned, and the write has no effect, for:

* an unmapped address, read or write (reads return 0);
* a write to a read-only register, or a read of a write-only one;
* a write with ``pstrb`` other than 4'hF;
* a configuration write while not idle;
* a value out of range (sizes outside 2048 to 65536, INDEX_BASE or a free
  bucket address with bits 6:0 set or above bit 47, BUCKETS above 32,
  CHAIN_LIMIT of 0 or above 255, GEAR_INDEX above 255);
* a FREE_PUSH_HI write while the free list holds 32 addresses, or for the
  address 0, which a control word would read as no overflow;
* a CTRL write that sets ENABLE while MIN_SIZE <= AVG_SIZE <= MAX_SIZE does not
  hold;
* an ABORT write whose bits 15:0 select a stream whose ABORT_FULL bit is set in
  the access phase (see Abort and release).

STATUS.IDLE is set when no stream has an open instance and nothing is in
flight anywhere in the block: no queued beat, no chunk being hashed, no probe or
write in the index and no record waiting or being sent. It is registered and
follows these events a few cycles late, as Where requests meet gives for an
ABORT write and for a configuration write.

Range checks apply to the whole 32-bit value written, so 0x00020800 is refused
by MIN_SIZE. In the other registers, bits that no field uses are ignored on a
write and read as 0. A FREE_PUSH_LO write is refused only for its ``pstrb``,
and an address with bits 6:0 set is refused by the FREE_PUSH_HI write that
would push it. GEAR_INDEX wraps from 255 to 0 after a GEAR_DATA_HI write.
An address that is not a multiple of 4 is unmapped, and a read ignores
``pstrb``. Reset clears the words kept from FREE_PUSH_LO and GEAR_DATA_LO, so a
HI write with no LO write since reset takes 0 as its low word. For example, one
FREE_PUSH_LO write followed by two FREE_PUSH_HI writes pushes two addresses
with the same low half.

ABORT, RELEASE, IRQ_STATUS, IRQ_ENABLE, FREE_PUSH and the counters work at any
time. An ABORT write is refused only by ABORT_FULL and by the checks that apply
to every write.

Counters
~~~~~~~~

Counters are 64 bits and count from reset. Reading the LO word returns bits 31:0
and captures bits 63:32 into a holding register that a read of any HI word
returns. Read LO first, then HI. The record counters (CHUNKS, NEW, DUPLICATE,
INDEX_ERRORS and ABORTS) count a record in the cycle after its eighth beat is
transferred. A LO read whose access phase falls in the cycle of that beat or
the cycle after therefore returns the count without the record.

.. list-table:: Counters
   :header-rows: 1

   * - n
     - Offset
     - Counts
   * - 0
     - 0x100
     - BYTES_IN, kept bytes accepted and not discarded by the drop state
   * - 1
     - 0x108
     - CHUNKS, chunk records sent
   * - 2
     - 0x110
     - NEW, chunk records sent with result NEW
   * - 3
     - 0x118
     - DUPLICATE, chunk records sent with result DUPLICATE
   * - 4
     - 0x120
     - MERGED, digests merged with an equal digest in flight
   * - 5
     - 0x128
     - PROBES, digests that started their own probe
   * - 6
     - 0x130
     - BUCKET_READS, bucket read bursts
   * - 7
     - 0x138
     - CHAIN_READS, bucket reads that followed an overflow address
   * - 8
     - 0x140
     - SPILLS, free buckets taken
   * - 9
     - 0x148
     - INDEX_ERRORS, chunk records sent with READ_ERROR, WRITE_ERROR or
       CHAIN_ERROR
   * - 10
     - 0x150
     - ABORTS, ABORT records sent (a refused ABORT write sends none)
   * - 11
     - 0x158
     - FREE_EMPTY, probes that had to wait for the free list, once per probe
       however long it waits. Waiting probes are counted one per cycle, lowest
       write-back entry first, so a probe whose wait ends before its turn is
       not counted. The interrupt is raised all the same.

Interrupts
~~~~~~~~~~

.. list-table:: IRQ_STATUS bits
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - INDEX_ERROR
     - a probe ends with READ_ERROR or WRITE_ERROR
   * - 1
     - CHAIN_ERROR
     - a probe ends with CHAIN_ERROR
   * - 2
     - FREE_EMPTY
     - a spill finds the free list empty, once per spill however long it
       waits, so a clear during the wait is not undone

A bit stays set until software writes 1 to it. When an event sets a bit in the
cycle that software clears it, the bit stays set. ``irq`` is a register that
follows ``IRQ_STATUS & IRQ_ENABLE`` being non-zero one cycle later.

Abort and release
-----------------

Writing a stream mask to ABORT aborts those streams. An abort drops only the
open chunk of the stream, the one not yet cut. The input queue, the residue,
every beat of the stream still inside the chunker, and the hashing of the open
chunk are discarded in the cycle of the write. Chunks that were already cut
complete normally and keep their records. The records of an aborted instance
are therefore a prefix of its chunks, followed by one ABORT record.

Exactly one ABORT record is sent for each stream bit of an accepted ABORT
write, also when the stream had no open instance. Its count field gives the
number of stream instances that were squashed. It is 1 in the usual case, 0
when nothing was open, and 2 or more when an earlier instance had been accepted
up to its TLAST but its last beats were still queued, so that its tail and its
END record were lost as well. Nothing of any other stream changes.

Only the oldest instance squashed can have chunks that survived, because the
later ones are still queued behind its tail. For example, with MIN_SIZE and
AVG_SIZE of 2048 and both masks 0, take an instance of 2144 bytes closed by
TLAST whose first chunk of 2048 bytes has been cut while its tail is still
queued, with one beat of the next instance behind it. An abort of the stream
then gives the CHUNK record of those 2048 bytes, followed by an ABORT record
with count 2 and offset 2048.

An ABORT or RELEASE write takes effect in the cycle after the access phase in
which ``pready`` completes it. We call that the abort cycle. A beat accepted up
to and including the access phase still belongs to the instance. It is counted
in BYTES_IN and is squashed with the other queued beats.

A DMA engine cannot withdraw a beat it has presented, so an abort also puts the
stream into the drop state (DROP register). Beats of the stream accepted from
the abort cycle on are discarded, and not counted in BYTES_IN, until software
writes the stream's bit to RELEASE. A beat accepted from the cycle after the
RELEASE access phase on starts a new instance at offset 0. The ABORT record
leaves before every record of an instance started after the RELEASE, also when
the RELEASE write directly follows the ABORT write.

ABORT records outstanding
~~~~~~~~~~~~~~~~~~~~~~~~~

A stream can have at most four ABORT records outstanding. Each stream bit of an
accepted ABORT write makes one ABORT record of that stream outstanding from the
cycle after the write's access phase. The record stops being outstanding in the
second cycle after the cycle in which its last beat (TLAST set, TID the stream)
is transferred on ``m_axis``. Only ABORT writes and ABORT records change the
number. Chunk and END records, the chunk tags, the beats of the stream and its
drop state play no part in it, and reset sets it to 0 for every stream.

Bit s of ABORT_FULL is set while stream s has four ABORT records outstanding. An
ABORT write is refused when, in its access phase, bits 15:0 of ``pwdata`` and
ABORT_FULL have a bit in common. A refused write completes with PSLVERR and has
no effect at all, also on the streams of its mask that had room: no stream is
aborted or enters the drop state, no ABORT record is sent and ABORTS does not
count. An accepted write has the effect described above on every stream of its
mask. A write with bits 15:0 equal to 0 is accepted and does nothing. Bits
31:16 are ignored.

Software that gets PSLVERR on an ABORT write reads ABORT_FULL until the bits it
needs are clear and writes again. A stalled record sink holds the ABORT records
that are waiting, so their streams stay full until ``m_axis`` moves again.

For example, with ``m_axis_tready`` held low and stream 0 open with no chunk
cut yet, six ABORT writes of 0x0001 in a row give four accepted writes and two
refused ones. ABORT_FULL reads 0x0001 from the cycle after the fourth access
phase. A write of 0xFFFF is then refused, and none of the sixteen streams is
aborted, while a write of 0xFFFE is accepted and aborts streams 1 to 15. When
``m_axis_tready`` rises, stream 0 sends its four ABORT records, the first with
count 1 and the others with count 0. Bit 0 of ABORT_FULL clears in the second
cycle after the last beat of the first of them.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - ABORT write and a beat of the same stream accepted in its access phase
     - the beat belongs to the aborted instance and is squashed with it
   * - ABORT write and a beat of the same stream accepted in the abort cycle
     - the beat is discarded by the drop state
   * - ABORT write and the cut of the stream's open chunk in the same cycle
     - a beat still inside the chunker in that cycle is discarded, so the chunk
       is dropped, while a cut whose beat has already left the chunker stands
   * - ABORT write and the digest of a cut chunk of that stream reaching the
       index in the same cycle
     - the chunk is unaffected and keeps its record
   * - ABORT and RELEASE of the same stream in one cycle
     - not possible, because they are separate registers, and a RELEASE before
       the ABORT has no effect on a stream that is not in the drop state
   * - two ABORT writes in a row
     - two ABORT records, the second with count 0, and the first already
       counts as outstanding in the access phase of the second
   * - ABORT write selecting a stream whose ABORT_FULL bit is set
     - PSLVERR, with no effect on any stream of the mask, no ABORT record and
       no count in ABORTS
   * - ABORT write and the last beat of one of the stream's ABORT records in
       the access phase or the cycle before
     - the record is still outstanding, so the write is refused if it is the
       stream's fourth, and from the second cycle after that beat it no longer
       counts
   * - refused ABORT write and a beat of the same stream accepted in its access
       phase or later
     - the beat belongs to the stream's instance as if no write had been made
   * - refused ABORT write and RELEASE, FREE_PUSH or a counter read
     - each is unaffected by the refusal, and DROP does not change
   * - ABORT write and a read of ABORT_FULL
     - a read returns the value in its own access phase, which includes a
       write accepted in an earlier access phase
   * - ABORT or RELEASE write and a read of DROP
     - DROP changes three cycles after the write's access phase, so a read in
       the transfer right behind the write, with no idle cycle between, still
       returns the old bits, and a read one cycle later returns the new ones
   * - ABORT write and a read of STATUS or a configuration write
     - STATUS.IDLE clears three cycles after the ABORT write's access phase,
       while its ABORT record waits, so a transfer right behind the write,
       with no idle cycle between, still sees IDLE set and a configuration
       write there is accepted. The ABORT record carries no configuration and
       leaves unchanged.
   * - equal digests in flight
     - one memory probe, the others DUPLICATE with its locator, and which one
       is NEW is free
   * - digests of one home bucket in flight
     - probes run in arrival order at the index
   * - RLAST of a read and the next AR
     - the ID of that read can be presented on AR in the cycle after its RLAST
       is accepted
   * - more lookups ready to read than free read IDs
     - which lookup gets the next free ID is free, and lookups of one home
       bucket keep their arrival order
   * - FREE_PUSH_HI write and a spill taking a bucket in the same cycle
     - both happen and the level changes by the difference, but a push into a
       full list is refused with PSLVERR even if a bucket is taken in that
       cycle
   * - configuration write and CTRL.ENABLE
     - a configuration write is refused unless ENABLE is clear and the block is
       idle
   * - configuration write in the access phase in which the block becomes
       idle or busy
     - decided by the STATUS.IDLE value that a read in that access phase
       would return
   * - CTRL write that clears ENABLE while an instance is open
     - ``s_axis_tready`` is low from the cycle after the access phase, the
       beat accepted in the access phase belongs to its instance, and the
       instance goes on when ENABLE is set again
   * - a counter increments in the access phase of a LO read of it
     - the read returns the value before the increment, and the HI word it
       captures belongs to that value
   * - IRQ event and a write-one-to-clear of the same bit in one cycle
     - the bit stays set
   * - records of different streams
     - order is free
