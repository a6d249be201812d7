Stord-CDC delta engine interface specification
==============================================

The delta engine takes one chunk at a time on an AXI4-Stream port and returns
its similarity sketch, three 64-bit super-features. When software sends a base
chunk ahead of the chunk, the engine also encodes the chunk as a delta against
that base and sends the delta on a second AXI4-Stream port. A result record of
eight beats leaves on a third port for every chunk. Software configures the
engine and reads its counters over APB4. The engine is a block of its own,
``sd_delta`` with the file list ``rtl/sd_delta.f``, and shares no state with
``sd_top``. This document specifies everything visible at its ports, fully
enough to verify the block from it.

A typical use is as follows. Stord-CDC reports a chunk as NEW, and software
sends it to the delta engine as a sketch job. It looks the super-features up in
its own sketch index. On a hit it fetches the similar chunk and sends a delta
job, the similar chunk as base and the new chunk as target. On a miss the chunk
goes to the compressor. A delta that is too large is discarded by software,
which the record tells it.

Clock and reset
---------------

The block has one clock, ``clk``, with a target of 575 MHz, and one active-low
asynchronous reset, ``rst_n``. The reset is released inside the block through a
two-stage synchronizer, so the logic leaves reset on the second rising edge of
``clk`` after ``rst_n`` goes high.

While ``rst_n`` is low and until the synchronized release, ``s_axis_tready``,
``pready``, ``m_axis_delta_tvalid``, ``m_axis_result_tvalid`` and ``irq`` are
low. No port accepts a transfer while the logic behind it is in reset.
``pready`` is a register that rises one cycle after the release, on the third
rising edge, and is then high in every access phase. An APB transfer whose
setup phase falls before the synchronized release (while ``rst_n`` is low, or
in the two cycles that end on the first and second rising edges after it
rises) is not a valid transfer. Its access phase waits for ``pready`` and is
completed with PSLVERR and no effect.

Reset applies to the whole block. Every register returns to its reset value,
every part, job, delta and record in flight is lost, and the contents of the
internal RAMs are undefined. Nothing depends on them, because after every reset
the block clears its anchor table (256 cycles) before ``s_axis_tready`` can
rise, and STATUS.CLEARING is set until then. A reset in the middle of a delta
or a record leaves that stream cut short. The peers must be reset with the
block or must discard a partial delta and a partial record.

After reset CTRL.ENABLE is 0 and ``s_axis_tready`` stays low, so a beat
presented in the first cycle after reset waits until software has written the
configuration and set CTRL.ENABLE, and until the table is clear. An APB access
whose setup phase falls in the first cycle after the release completes
normally, in its first access phase.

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
     - byte lane i in bits 8i+7:8i, lane 0 first
   * - ``s_axis_tkeep``
     - in
     - 8
     - lane i holds a byte of the part when bit i is set, any pattern is legal,
       sparse and all-zero included
   * - ``s_axis_tuser``
     - in
     - 1
     - part kind, 1 for a base part and 0 for a target part, taken from the
       first beat of the part
   * - ``s_axis_tid``
     - in
     - 8
     - job tag, taken from the first beat of the part
   * - ``s_axis_tlast``
     - in
     - 1
     - last beat of a part
   * - ``s_axis_tvalid``
     - in
     - 1
     - beat valid
   * - ``s_axis_tready``
     - out
     - 1
     - beat accepted when high with ``s_axis_tvalid``

.. list-table:: Delta output, AXI4-Stream master
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_axis_delta_tdata``
     - out
     - 64
     - delta bytes, lane 0 first, unkept lanes 0
   * - ``m_axis_delta_tkeep``
     - out
     - 8
     - 8'hFF on every beat but the last, whose kept lanes are the low
       ones and may be none
   * - ``m_axis_delta_tid``
     - out
     - 8
     - job tag
   * - ``m_axis_delta_tlast``
     - out
     - 1
     - last beat of a job's delta
   * - ``m_axis_delta_tvalid``
     - out
     - 1
     - beat valid
   * - ``m_axis_delta_tready``
     - in
     - 1
     - beat accepted when high with ``m_axis_delta_tvalid``

.. list-table:: Result output, AXI4-Stream master
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_axis_result_tdata``
     - out
     - 64
     - record beat
   * - ``m_axis_result_tid``
     - out
     - 8
     - job tag
   * - ``m_axis_result_tlast``
     - out
     - 1
     - eighth beat of a record
   * - ``m_axis_result_tvalid``
     - out
     - 1
     - beat valid
   * - ``m_axis_result_tready``
     - in
     - 1
     - beat accepted when high with ``m_axis_result_tvalid``

.. list-table:: Registers, APB4 slave
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - byte address
   * - ``pwdata``
     - in
     - 32
     - write data
   * - ``pstrb``
     - in
     - 4
     - write strobes, a write must have all four set
   * - ``pprot``
     - in
     - 3
     - ignored
   * - ``prdata``
     - out
     - 32
     - read data, 0 on an error
   * - ``pready``
     - out
     - 1
     - high in every access phase, low in reset and in the cycle after it
   * - ``pslverr``
     - out
     - 1
     - error response, see Registers

Every output valid stays high until its transfer, with its data stable, as
AXI4-Stream requires. ``s_axis_tready`` never depends on ``s_axis_tvalid`` in
the same cycle.

Parts and jobs
--------------

The input carries parts. A part starts with the first beat accepted after reset
or after the previous part's TLAST, and ends with its own TLAST. Its kind
(TUSER) and tag (TID) are taken from its first beat, and later beats' TUSER and
TID are ignored. Only kept bytes belong to the part, in lane order, so a beat
with TKEEP 8'b1010_0001 contributes lanes 0, 5 and 7 in that order. A beat with
TKEEP zero contributes nothing, and a part of one such beat with TLAST is empty.
Byte positions count from 0 at the first byte of the part. Every result depends
only on the byte sequence of each part, never on how it was split into beats,
which lanes were kept, or on stalls.

A job is zero or more base parts followed by one target part. The job's tag is
the tag of its target part. Every base part, an empty one included, discards
any earlier base of the job. A job has a base (HAS_BASE) when its last base
part holds 1 to 65,536 bytes. Such a job is a delta job, and every other job is
a sketch job. A sketch job's target is sketched only and gives no delta.

For example, the parts base B1 (tag 7), target T1 (tag 3), target T2 (tag 4),
base B2, empty base B3, target T3 (tag 5) make three jobs. The first, tag 3, is
a delta job of T1 against B1. The second, tag 4, is a sketch job. The third, tag
5, is a sketch job with BASE_REPLACED, because B3 discarded B2 and is empty.

A part of more than 65,536 bytes is too long. Bytes from position 65,536 on are
dropped up to the part's TLAST. A too-long base cannot be a base (the job's
BASE_TOO_LONG bit is set and the target is only sketched). A too-long target
is sketched and, in a delta job, encoded over its first 65,536 bytes, and the
record's TARGET_TOO_LONG bit is set. Lengths in the record count every byte of
the part, the dropped ones included, and stop at 2^32 - 1.

Anchors
-------

Anchors are positions chosen by content, the same in base and target parts.
For the byte at position p of a part, with p of at least 15, the window hash is
a cyclic-polynomial (Buzhash) hash of the 16 bytes ending at p::

    h(p) = XOR over j = 0 to 15 of rotl32(T[b(p - j)], j)

where b(i) is the byte at position i and rotl32(x, j) rotates the 32-bit word x
left by j bits. T is a fixed table of 256 words of 32 bits. T[0] to T[255],
then the sketch multipliers M(0) to M(11) with bit 0 forced to 1 by an OR, then
the sketch addends A(0) to A(11) are 280 successive 32-bit outputs of MT19937
seeded by ``init_by_array`` with the key {0x5344D17A}, as successive calls of
Python's ``random.Random(0x5344D17A).getrandbits(32)`` return them.
``rtl/include/gen_sd_delta_tables.py`` writes them into
``rtl/include/sd_delta_t.vh``, ``rtl/include/sd_delta_tables.vh`` and a C
header for the reference model. T[0] is 0x1A59FB54. Position p is an anchor
when ``(h(p) & ANCHOR_MASK) == 0`` and p is at least 8 positions after the
previous anchor of the part (p - a >= 8), or the part has no earlier anchor.
Positions 0 to 14 are never anchors, and neither are positions from 65,536 on.

The 16 bytes ending at an anchor p are its window, starting at p - 15.

Example: for a part of 256 bytes with b(i) = (i * i + 3 * i + 1) mod 256 and
ANCHOR_MASK 0x0F, the anchors are 18, 49, 81, 97, 105, 117, 131, 141, 166,
177, 193 and 219, and h(18) = 0x2CB0FC40. For the 16 bytes 0x00 to 0x0F,
h(15) = 0xD74ADCC8.

Sketch
------

Every target part gets a sketch, whether or not the job has a base. Twelve
32-bit features f(0) to f(11) start at 0. For every anchor p of the target, in
order, and each i::

    f(i) = max(f(i), (M(i) * h(p) + A(i)) mod 2^32)

with unsigned compare and multiply. M(i) (odd) and A(i) are the constants
SD_DELTA_M_i and SD_DELTA_A_i of ``rtl/include/sd_delta_tables.vh``, drawn as
given under Anchors, for example M(0) = 0x9442A949 and A(0) = 0xA0240B8B. At
the end of the target, super-feature k (k = 0, 1, 2) is the CRC-64/XZ of the 16
bytes f(4k), f(4k+1), f(4k+2), f(4k+3), each as 4 bytes little-endian.
CRC-64/XZ has polynomial 0x42F0E1EBA9EA3693, reflected input and output,
initial value and final XOR of all ones, and gives 0x995DC9BBDF1939FA for the
ASCII bytes "123456789". A target with no anchor has status NO_ANCHOR and
super-features 0. The sketch never depends on the base.

Example: the 256-byte part of the anchor example, as a target, has 12 anchors
and the super-features 0x483BB8797073D828, 0xDE6BFE7275B6459F and
0x8A7D4FC1934DA9AC.

Delta encoding
--------------

A delta job encodes its target t, of n bytes (at most 65,536), against its
base b, of m bytes. The encoder finds matches through the anchors and writes
instructions that copy base bytes or insert literal bytes.

Anchor table
~~~~~~~~~~~~

The base's anchors fill a direct-mapped table of 4,096 entries. An anchor q
with hash h writes entry ``h[19:8]`` with the check field ``h[27:20]`` and the
position q. A later anchor replaces an earlier one with the same index. The
table is empty at the start of every base part and holds only the job's last
base. For every anchor p of the target, the entry ``h(p)[19:8]`` is read, and
if it was written by this base with check field ``h(p)[27:20]``, the pair
(p, q) is a candidate. Candidates are taken in order of p. A candidate's window
need not equal the base window at q (a false candidate), because only 8 bits of
the hash are checked.

Matching
~~~~~~~~

The encoder keeps a cursor C, the first target byte not yet covered by an
instruction, and d = q - p is the diagonal of a candidate. The rules, in the
order in which they apply, are given below as pseudo-code, which is the
definition the reference model follows:

.. code-block:: none

   C = 0
   for each candidate (p, q) in order of p:
       ws = p - 15
       d = q - p
       while ws >= C + 4096:                  # literal flush
           INSERT t[C .. C+4095]; C = C + 4096
       if ws < C: drop                        # window before the cursor
       if t[ws .. p] != b[q-15 .. q]: drop    # false candidate
       s = ws                                 # backward compare
       while s > C and s + d > 0 and t[s-1] == b[s-1+d]: s = s - 1
       literals(C, s)                         # pending literals before the match
       e = p + 1
       repeat:
           while e < n and e + d < m and t[e] == b[e+d]: e = e + 1
           COPY offset s + d, length e - s; C = e
           if e + 16 < n and e + 16 + d < m and t[e] != b[e+d]
              and t[e+1 .. e+16] == b[e+1+d .. e+16+d]:
               INSERT t[e .. e]; s = e + 1; C = s; e = s + 16
               continue repeat                # same-diagonal resume
           break
   literals(C, n)

   literals(C, x):
       while C < x:
           k = min(4096, x - C); INSERT t[C .. C+k-1]; C = C + k

A candidate whose window starts before the cursor is dropped, and so is a false
candidate. A match is at least 16 bytes. The backward compare stops at the
cursor, at base position 0 and at the first byte that differs. The forward
compare stops at the first byte that differs, at the end of the base and at the
end of the target. When the forward compare stopped at a differing byte e and
the 16 bytes after e equal the base on the same diagonal, byte e becomes an
INSERT of one byte and the copy continues from e + 1 with a new COPY. A run of
pending literals is sent as INSERTs of 4,096 bytes and one of the remainder,
never as a longer INSERT. The first 4,096 pending literals are sent as soon as
no candidate with a window start before C + 4,096 can match, so a candidate
starting at C + 4,096 or later never reaches back past that point. The outcome
depends on byte positions only.

Where windows of the base repeat, later anchors replace earlier ones in the
table and the instructions follow from the rules above. The reference model
gives them. A target equal to a base in which no 16-byte window repeats gives one COPY of
the whole target, provided one of its anchors has an entry that no later base
anchor replaced. A target
that differs from such a base in one byte, with anchors before and after it,
gives COPY, INSERT of one byte, COPY.

Delta format
~~~~~~~~~~~~

The delta is a byte sequence of instructions. The opcode is in bits 7:6 of an
instruction's first byte. Applying the instructions in order, each appending to
the output, rebuilds the target.

.. list-table:: Instructions
   :header-rows: 1

   * - Instruction
     - Bytes
     - Layout
   * - INSERT
     - 2 + k
     - byte 0 bits 7:6 = 2'b00, bits 5:4 = 0, bits 3:0 = (k - 1)[11:8];
       byte 1 = (k - 1)[7:0]; then the k literal bytes, k from 1 to 4,096
   * - COPY
     - 5
     - byte 0 = 0x40 (bits 7:6 = 2'b01, bits 5:0 = 0); bytes 1 and 2 = base
       offset, little-endian; bytes 3 and 4 = length - 1, little-endian, for a
       length from 16 to 65,536 bytes of the base from the offset

Opcodes 2'b10 and 2'b11 and nonzero bits 5:4 of an INSERT or 5:0 of a COPY are
never written. A decoder rejects them, a COPY that reads past the end of the
base, and an instruction cut short by the end of the delta.

Examples, with the bytes in stream order:

* An 8 KiB target equal to its base, without repeated windows: one COPY of
  offset 0 and length 8,192, ``40 00 00 FF 1F``. The delta is 5 bytes, one beat
  with TKEEP 8'h1F and TLAST.
* The same target with byte 4,000 replaced by 0xAA: ``40 00 00 9F 0F``
  (COPY 0, 4,000), ``00 00 AA`` (INSERT of one byte), ``40 A1 0F 5E 10`` (COPY
  4,001, 4,191). The delta is 13 bytes, a full beat and a beat with TKEEP 8'h1F.
* A 5,000-byte target without candidates: ``0F FF`` and 4,096 literals, then
  ``03 87`` and 904 literals, 5,004 bytes.

Output limit
~~~~~~~~~~~~

DELTA_LIMIT caps the delta bytes of a job. The delta is the longest run of
whole instructions, from the first, whose total size is at most DELTA_LIMIT. If
that leaves out any instruction, the record has OVER_LIMIT, the delta ends
after the last instruction that fits, and the rest of the job is consumed
without delta output. An instruction is never cut. For example, with
DELTA_LIMIT 12 the substituted example above sends its first two instructions,
8 bytes, and sets OVER_LIMIT, and with DELTA_LIMIT 13 it sends all 13 bytes.
DELTA_LIMIT 0 gives an empty delta for every job with a non-empty target.

Delta stream
~~~~~~~~~~~~

A delta job of L delta bytes sends L / 8 (rounded down) full beats and one
last beat with TLAST that holds the remaining L mod 8 bytes in its low lanes.
The last beat has TKEEP zero when L is a multiple of 8, so an empty delta (an
empty target, or DELTA_LIMIT below the first instruction) is one beat with
TKEEP zero and TLAST. Every beat carries the job tag in TID. Sketch jobs send
nothing on this port. The deltas of successive jobs leave in job order, and a
job's delta and its record need no later input to leave.

Result records
--------------

Every job gives one record of eight beats on ``m_axis_result``, with the job
tag in TID and TLAST on the eighth beat. Records leave in job order. Fields
are unsigned, and bits not listed are 0.

.. list-table:: Record beats
   :header-rows: 1

   * - Beat
     - Bits 31:0
     - Bits 63:32
   * - 0
     - STATUS in bits 15:0
     - DELTA_LEN, delta bytes sent (0 for a sketch job)
   * - 1
     - BASE_LEN, bytes of the job's last base part (0 without one)
     - TARGET_LEN, bytes of the target part
   * - 2
     - COPIES, COPY instructions in the delta
     - INSERTS, INSERT instructions in the delta
   * - 3
     - COPY_BYTES, target bytes covered by the COPYs
     - INSERT_BYTES, literal bytes in the INSERTs
   * - 4
     - ANCHORS, anchors of the target
     - 0
   * - 5, 6, 7
     - super-feature 0, 1, 2, bits 31:0
     - bits 63:32

.. list-table:: Status bits
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - HAS_BASE
     - the job is a delta job
   * - 1
     - NO_ANCHOR
     - the target has no anchor (an empty target included)
   * - 2
     - BASE_REPLACED
     - the job has two or more base parts
   * - 3
     - OVER_LIMIT
     - the delta was cut at DELTA_LIMIT
   * - 4
     - BASE_TOO_LONG
     - the job's last base part holds more than 65,536 bytes
   * - 5
     - TARGET_TOO_LONG
     - the target part holds more than 65,536 bytes

The counts of beats 2 and 3 describe the delta as sent, so with OVER_LIMIT they
stop at the last instruction sent. Without OVER_LIMIT, COPY_BYTES plus
INSERT_BYTES equals the encoded target length.

Result credits
~~~~~~~~~~~~~~

At most four jobs can be in the block whose records have not left. A job
counts from the acceptance of the first beat of its target part until the
transfer of the eighth beat of its record. While four jobs count, the first
beat of a further target part waits with ``s_axis_tready`` low. Base parts and
later beats of a target are not held by this rule. With the result sink
stalled, four short sketch jobs are therefore accepted and the fifth target
waits until a record leaves.

Registers
---------

The registers are 32 bits wide at word addresses. A read returns the value in
its own access phase, and a write takes effect at the end of its access phase.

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
     - 0x53440110
     - bits 31:16 0x5344, bits 15:12 major and 11:8 minor version (0.1),
       bits 7:0 block code 0x10
   * - 0x004
     - CTRL
     - RW
     - 0
     - bit 0 ENABLE, ``s_axis_tready`` is low while it is clear
   * - 0x008
     - STATUS
     - RO
     - 2
     - bit 0 IDLE, bit 1 CLEARING (anchor table clear after reset)
   * - 0x00C
     - IRQ_STATUS
     - RW1C
     - 0
     - bits 3:0, events, see Interrupts
   * - 0x010
     - IRQ_ENABLE
     - RW
     - 0
     - bits 3:0, one enable per IRQ_STATUS bit
   * - 0x020
     - ANCHOR_MASK
     - RW, config
     - 0x0F
     - bits 7:0, anchor mask over bits 7:0 of the window hash
   * - 0x024
     - DELTA_LIMIT
     - RW, config
     - 0x1FFFF
     - bits 16:0, largest delta in bytes
   * - 0x100 + 8n
     - counter n, LO
     - RO
     - 0
     - bits 31:0, the read also captures bits 63:32
   * - 0x104 + 8n
     - counter n, HI
     - RO
     - 0
     - bits 63:32 as captured by the last LO read of any counter

STATUS.IDLE is set when CLEARING is clear and nothing is in the block: no open
part, no job whose record has not left, no delta beat waiting. A job starts
with its first part, so a base part that has ended keeps IDLE clear until the
record of its job has left. Software therefore never changes the configuration
between a base and its target. IDLE does not depend on CTRL.ENABLE.

The registers marked config are written only while CTRL.ENABLE is clear and
STATUS.IDLE is set. PSLVERR is returned, and the access has no effect, for:

* an unmapped address, read or write, which includes an address that is not a
  multiple of 4 (reads return 0);
* a write to a read-only register;
* a write with ``pstrb`` other than 4'hF;
* a configuration write while CTRL.ENABLE is set or STATUS.IDLE is clear;
* a value with bits set above its field in ANCHOR_MASK or DELTA_LIMIT.

In CTRL, IRQ_STATUS and IRQ_ENABLE, bits that no field uses are ignored on a
write and read as 0. A read ignores ``pstrb``.

Counters
~~~~~~~~

Counters are 64 bits and count from reset. Each is updated from a record in
the cycle its eighth beat is transferred. Reading the LO word returns bits
31:0 and captures bits 63:32 into one holding register that a read of any HI
word returns. Read LO first, then HI.

.. list-table:: Counters
   :header-rows: 1

   * - n
     - Offset
     - Name
     - Adds, per record
   * - 0
     - 0x100
     - JOBS
     - 1
   * - 1
     - 0x108
     - BASE_BYTES
     - BASE_LEN
   * - 2
     - 0x110
     - TARGET_BYTES
     - TARGET_LEN
   * - 3
     - 0x118
     - DELTA_BYTES
     - DELTA_LEN
   * - 4
     - 0x120
     - COPIES
     - COPIES
   * - 5
     - 0x128
     - INSERTS
     - INSERTS
   * - 6
     - 0x130
     - COPY_BYTES
     - COPY_BYTES
   * - 7
     - 0x138
     - OVER_LIMIT
     - 1 with OVER_LIMIT
   * - 8
     - 0x140
     - TOO_LONG
     - 1 with BASE_TOO_LONG or TARGET_TOO_LONG

Interrupts
~~~~~~~~~~

IRQ_STATUS bits are set in the cycle the eighth beat of a record is
transferred.

.. list-table:: Interrupt bits
   :header-rows: 1

   * - Bit
     - Name
     - Set by a record
   * - 0
     - RECORD
     - every record
   * - 1
     - OVER_LIMIT
     - with OVER_LIMIT
   * - 2
     - TOO_LONG
     - with BASE_TOO_LONG or TARGET_TOO_LONG
   * - 3
     - BASE_REPLACED
     - with BASE_REPLACED

A bit stays set until software writes 1 to it. When an event sets a bit in the
cycle that software clears it, the bit stays set. ``irq`` is a register that
follows ``IRQ_STATUS & IRQ_ENABLE`` being non-zero one cycle later.

Errors and special cases
------------------------

.. list-table::
   :header-rows: 1

   * - Event
     - Response
   * - part longer than 65,536 bytes
     - bytes from 65,536 on are dropped to TLAST. A base sets BASE_TOO_LONG
       and leaves a sketch job. A target sets TARGET_TOO_LONG and is sketched
       and encoded over its first 65,536 bytes
   * - base part after a base part
     - the earlier base is discarded and the table emptied, BASE_REPLACED
   * - empty base part
     - discards any earlier base, and a job whose last base is empty is a
       sketch job
   * - empty target part
     - a record with TARGET_LEN 0 and NO_ANCHOR, and for a delta job a delta
       of one beat with TKEEP zero and TLAST
   * - delta over DELTA_LIMIT
     - the delta ends early, OVER_LIMIT
   * - APB errors
     - PSLVERR, no effect (see Registers)

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - a record updates a counter in the access phase of a read of it
     - the read returns the value before the update
   * - a record sets an IRQ_STATUS bit in the access phase of a write of 1
     - the bit stays set
   * - a CTRL write clears ENABLE while a part is open
     - ``s_axis_tready`` is low from the cycle after the access phase, the beat
       accepted in the access phase belongs to the part, and the part goes on
       when ENABLE is set again. Jobs already accepted complete
   * - a CTRL write sets ENABLE while CLEARING is set
     - accepted, ``s_axis_tready`` stays low until CLEARING clears
   * - a configuration write in the access phase in which the block becomes
       idle or busy
     - decided by STATUS.IDLE as read in that access phase
   * - a job's delta and its record
     - leave on their own ports, in either order. A job's record can wait until
       its delta has been taken, so the delta must be drained without waiting
       for the record. For example, with ``m_axis_delta_tready`` held low, the
       record of a job with a delta of 102 bytes does not leave
   * - the delta sink stalls
     - the block stops taking input once its buffers fill, and no byte or
       decision changes
