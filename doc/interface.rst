Interface
=========

Velletri-MUD is a soft-output linear MMSE detector for 5G NR PUSCH. You
post jobs as 512-byte descriptors in a ring in memory, and the block reads
the antenna samples and channel estimates that each job names, writes one
LLR stream per UE and one SINR record per channel block, and then writes a
64-byte completion record into a second ring. It has one clock
(491.52 MHz), one active-low reset, an AXI4-Lite 32-bit slave for its
registers, one AXI4 512-bit master with 64-bit addresses for all data, and
one level interrupt per context. A context serves one component carrier:
it has its own rings, control and status registers, counters and
interrupt line, and the block interleaves the work of its contexts (see
Contexts).

Field positions, offsets and codes in this document are those of
``rtl/vmd_defs.vh``. The C header ``sw/vmd_regs.h`` carries the same
values for software.

Ports
-----

The top level is ``vmd_top``. Every signal is sampled on the rising edge
of ``clk``.

=================== ========= ======= =====================================================
Port                Direction Width   Description
=================== ========= ======= =====================================================
clk                 in        1       Clock, 491.52 MHz
rst_n               in        1       Reset, active low, synchronized inside the block
s_axil_awaddr       in        12      Register write address (byte offset)
s_axil_awprot       in        3       Ignored
s_axil_awvalid      in        1
s_axil_awready      out       1
s_axil_wdata        in        32
s_axil_wstrb        in        4       Byte enables
s_axil_wvalid       in        1
s_axil_wready       out       1
s_axil_bresp        out       2       OKAY or SLVERR
s_axil_bvalid       out       1
s_axil_bready       in        1
s_axil_araddr       in        12      Register read address (byte offset)
s_axil_arprot       in        3       Ignored
s_axil_arvalid      in        1
s_axil_arready      out       1
s_axil_rdata        out       32
s_axil_rresp        out       2       OKAY or SLVERR
s_axil_rvalid       out       1
s_axil_rready       in        1
m_axi_arid          out       4       Always 0
m_axi_araddr        out       64      Always a multiple of 64
m_axi_arlen         out       8       Beats minus one, at most BURST_BEATS - 1
m_axi_arsize        out       3       Always 6 (64 bytes)
m_axi_arburst       out       2       Always INCR
m_axi_arlock        out       1       Always 0
m_axi_arcache       out       4       AXI_ATTR.ARCACHE
m_axi_arprot        out       3       AXI_ATTR.ARPROT
m_axi_arvalid       out       1
m_axi_arready       in        1
m_axi_rid           in        4       Ignored
m_axi_rdata         in        512
m_axi_rresp         in        2       SLVERR and DECERR fail the burst's beat
m_axi_rlast         in        1
m_axi_rvalid        in        1
m_axi_rready        out       1
m_axi_awid          out       4       Always 0
m_axi_awaddr        out       64      Always a multiple of 64
m_axi_awlen         out       8       Beats minus one, at most BURST_BEATS - 1
m_axi_awsize        out       3       Always 6 (64 bytes)
m_axi_awburst       out       2       Always INCR
m_axi_awlock        out       1       Always 0
m_axi_awcache       out       4       AXI_ATTR.AWCACHE
m_axi_awprot        out       3       AXI_ATTR.AWPROT
m_axi_awvalid       out       1
m_axi_awready       in        1
m_axi_wdata         out       512
m_axi_wstrb         out       64      Byte enables, set only on bytes the job owns
m_axi_wlast         out       1
m_axi_wvalid        out       1
m_axi_wready        in        1
m_axi_bid           in        4       Ignored
m_axi_bresp         in        2       SLVERR and DECERR fail the burst
m_axi_bvalid        in        1
m_axi_bready        out       1
irq                 out       N       One line per context (N = CONTEXTS). Bit ``c``
                                      is high while context ``c``'s IRQ_STATUS &
                                      IRQ_ENABLE is nonzero
=================== ========= ======= =====================================================

=============== ======= ==================================================
Parameter       Default Meaning
=============== ======= ==================================================
PE_COUNT        64      Antenna PEs of the array (16 in the layout build)
BURST_BEATS     16      Longest AXI burst
MAX_OUTSTANDING 32      Read beats in flight, counted in full bursts (at
                        most MAX_OUTSTANDING x BURST_BEATS beats in up to
                        2 x MAX_OUTSTANDING bursts)
WR_OUTSTANDING  128     Write bursts issued and not yet answered by a B
                        response
SB_DEPTH        1024    Sample buffer depth in 64-byte beats
CONTEXTS        4       Contexts, 2 to 4 (4 in every build of ``vmd_top``)
=============== ======= ==================================================

The master uses one ID in each direction, so read data and write
responses return in request order. It never lets a burst cross a 4 KB
boundary and it sends the W beats of its bursts in AW order. It issues a
read burst only after reserving buffer space for it, so read data is never
held back for lack of space. The block does not order its reads after its
own writes, so the buffers of jobs in flight at one time, in every
context, must not overlap.

The block is specified for a memory that returns the first R beat of a
read up to 300 cycles after its AR handshake and raises BVALID for a write
up to 300 cycles after its WLAST beat. Within these latencies the memory
does not lower the block's rate: MAX_OUTSTANDING covers the reads, and
WR_OUTSTANDING covers the write traffic of 16 one-layer 256QAM UEs (about
16.4 bursts per 48-cycle group). With a slower memory the master stops
issuing at these limits until responses return, so the rate falls, but no
request, beat or response is lost or reordered, and errors, abort and
completion order work as described below.

The slave accepts a write address and write data in either order and
answers each write with one B response after both have arrived. It holds
one write and one read at a time. The low two address bits are ignored.

Registers
---------

All registers are 32 bits wide. They sit in one page of 256 bytes per
context: page ``c`` starts at ``0x100 c`` and holds context ``c``'s
registers at the offsets of the table, so context 0 keeps the offsets
themselves. ID, VERSION and AXI_ATTR are global and exist in page 0 only.
Their offsets in the other pages, offsets 0x070 to 0x0FF of every page and
every page from CONTEXTS on (0x400 to 0xFFF with four contexts) are
unmapped, as is every offset not in the table: a read returns zero with
SLVERR, and a write is ignored with SLVERR. A write
to a read-only register, or to the read-only bits of a register, is ignored
and gets OKAY. ``s_axil_wstrb`` selects the bytes that a write changes.
For the write-one registers (CTRL.ABORT, IRQ_STATUS, CNT_CLEAR), a bit in a
byte without its strobe is written as 0.

========= ============= ====== =========== ============================================
Offset    Name          Access Reset       Description
========= ============= ====== =========== ============================================
0x000     ID            RO     0x564D4455  Block identifier (page 0 only)
0x004     VERSION       RO     0x00020000  Interface version 2.0 (page 0 only)
0x008     CTRL          RW     0x00000000  Enable and abort
0x00C     STATUS        RO     0x00000001  Idle, busy, abort and fatal state
0x010     DESC_BASE_LO  RW     0x00000000  Descriptor ring base, bits 31:0 (5:0 read 0)
0x014     DESC_BASE_HI  RW     0x00000000  Descriptor ring base, bits 63:32
0x018     DESC_SIZE     RW     0x00000001  log2 of the descriptor ring entries
0x01C     DESC_PROD     RW     0x00000000  Descriptor producer index (doorbell)
0x020     DESC_CONS     RW     0x00000000  Descriptor consumer index
0x024     CPL_BASE_LO   RW     0x00000000  Completion ring base, bits 31:0 (5:0 read 0)
0x028     CPL_BASE_HI   RW     0x00000000  Completion ring base, bits 63:32
0x02C     CPL_SIZE      RW     0x00000001  log2 of the completion ring entries
0x030     CPL_PROD      RW     0x00000000  Completion producer index
0x034     CPL_CONS      RW     0x00000000  Completion consumer index
0x038     IRQ_STATUS    W1C    0x00000000  Interrupt causes
0x03C     IRQ_ENABLE    RW     0x00000000  Interrupt enables
0x040     LAST_TAG      RO     0x00000000  TAG of the last completion record written
0x044     LAST_STATUS   RO     0x00000000  STATUS, DETAIL and pivot flag of that record
0x048     CNT_JOBS      RO     0x00000000  Completion records written
0x04C     CNT_DESC_INV  RO     0x00000000  Records with status DESC_INVALID
0x050     CNT_READ_ERR  RO     0x00000000  Records with status READ_ERROR
0x054     CNT_WRITE_ERR RO     0x00000000  Records with status WRITE_ERROR
0x058     CNT_ABORTED   RO     0x00000000  Records with status ABORTED
0x05C     CNT_PIVOT     RO     0x00000000  Pivot-flagged items of completed jobs
0x060     CNT_CLEAR     WO     0x00000000  Counter clear, one bit per counter, reads 0
0x064     AXI_ATTR      RW     0x00000303  Cache and protection attributes of the master
                                           (page 0 only)
0x068     SLICE_PRBS    RW     0x00000000  Slice length in PRBs, 0 for whole jobs
0x06C     WEIGHT        RW     0x00000001  Slices per turn of the context
========= ============= ====== =========== ============================================

Register fields
~~~~~~~~~~~~~~~

========================= ====== ======== ===========================================
Field                     Bits   Access   Meaning
========================= ====== ======== ===========================================
CTRL.ENABLE               0      RW       1 fetches descriptors while DESC_PROD
                                          differs from DESC_CONS
CTRL.ABORT                1      W1S      Writing 1 starts an abort. Reads 1 until
                                          the abort is done
STATUS.IDLE               0      RO       Nothing in flight, no fetch pending, no abort
STATUS.BUSY               1      RO       At least one job in flight
STATUS.ABORT_DONE         2      RO       An abort has completed
STATUS.HALTED             3      RO       A fatal error halted the block
STATUS.FATAL_CAUSE        5:4    RO       0 none, 1 descriptor read, 2 completion write
STATUS.FATAL_INDEX        31:16  RO       Ring index of the failing descriptor or
                                          completion entry
DESC_SIZE, CPL_SIZE       3:0    RW       log2 of the entry count, 1 to 15
DESC_PROD, DESC_CONS,     15:0   RW       Ring index, held modulo 2^SIZE
CPL_PROD, CPL_CONS
IRQ_STATUS.JOB_DONE       0      W1C      A completion record was written
IRQ_STATUS.JOB_ERROR      1      W1C      A record with status other than OK was
                                          written
IRQ_STATUS.ABORT_DONE     2      W1C      An abort completed
IRQ_STATUS.FATAL          3      W1C      A fatal error halted the block
IRQ_ENABLE                3:0    RW       One enable per IRQ_STATUS bit
LAST_STATUS.STATUS        7:0    RO       Status code of the last record
LAST_STATUS.DETAIL        15:8   RO       Detail byte of the last record
LAST_STATUS.PIVOT         16     RO       Pivot flag of the last record
CNT_CLEAR                 5:0    WO       Bit n clears counter n (JOBS, DESC_INV,
                                          READ_ERR, WRITE_ERR, ABORTED, PIVOT)
AXI_ATTR.ARCACHE          3:0    RW       Drives m_axi_arcache
AXI_ATTR.ARPROT           6:4    RW       Drives m_axi_arprot
AXI_ATTR.AWCACHE          11:8   RW       Drives m_axi_awcache
AXI_ATTR.AWPROT           14:12  RW       Drives m_axi_awprot
SLICE_PRBS                8:0    RW       0 runs each job as one slice. Otherwise
                                          the slice length in PRBs, rounded up to
                                          whole channel blocks of each job
WEIGHT                    3:0    RW       Slices that the context takes in one
                                          turn, 1 to 15
========================= ====== ======== ===========================================

Bits not named in the table read as zero and ignore writes. The ring index
registers hold 16 bits, and a value written to them is stored modulo the
ring size. A write of 0 to a SIZE register is ignored, and values above 15
cannot be written because the field is four bits wide. A SIZE write that
takes effect also sets the ring's two index registers to 0. AXI_ATTR can be
written at any time and applies to bursts requested from the next cycle on.
SLICE_PRBS and WEIGHT can be written at any time. A job is sliced by the
SLICE_PRBS value of its context in the cycle of its descriptor fetch
request, and a WEIGHT write applies from the context's next pick. A write
of 0 to WEIGHT is ignored.

LAST_TAG, LAST_STATUS and the counters change in the cycle in which
CPL_PROD advances, that is, after the write response of the record. CNT_JOBS
counts every record and the four error counters count records by status.
CNT_PIVOT adds the record's PIVOT_BLOCKS. All counters are 32 bits and wrap.

A job is in flight from its descriptor fetch request until the write
response of its completion record. The registers of a page, STATUS and
the interrupt causes included, describe the jobs of its own context only.
Interrupt line ``irq[c]`` is high while ``IRQ_STATUS & IRQ_ENABLE`` of
context ``c`` is nonzero. IRQ_STATUS bits are set by events
whatever IRQ_ENABLE holds, so you can poll them with the interrupt
disabled.

Normal operation
----------------

You start each context through its own page in the same way. To start,
you write the ring registers while CTRL.ENABLE is 0 and STATUS.BUSY is 0:

1. Write DESC_BASE_LO/HI and CPL_BASE_LO/HI (64-byte aligned).
2. Write DESC_SIZE and CPL_SIZE (this clears the four indices).
3. If a ring should not start at entry 0, write its two indices with one
   value.
4. Write IRQ_ENABLE, then CTRL with ENABLE set.

To post jobs, you write descriptors at ring entries DESC_PROD onward
(entry ``i`` at ``DESC_BASE + 512 i``) and then write the new producer
index to DESC_PROD. The block fetches each descriptor with one 8-beat read,
split into two bursts where the entry crosses a 4 KB boundary, and
advances DESC_CONS once the read has returned (before validation). The
block works on up to three slices at once, one loaded, one computing and
one writing back, where a job is one slice unless SLICE_PRBS is set (see
Contexts). The jobs of a context complete in descriptor order. Each
completion record is written at ``CPL_BASE + 64 CPL_PROD``, and CPL_PROD
advances after the write response of the record, so a record is in memory
when you see the index move. You consume records and write CPL_CONS.

Every descriptor that DESC_CONS has counted gets exactly one completion
record, whatever happens to it, except after a fatal completion write
error or a reset (see below).

Rings
~~~~~

A ring holds ``2^SIZE`` entries, SIZE 1 to 15, with indices 0 to
``2^SIZE - 1`` that wrap. The descriptor ring is empty when DESC_PROD equals
DESC_CONS. The completion ring is full when ``(CPL_PROD + 1) mod 2^SIZE``
equals CPL_CONS. You can therefore use ``2^SIZE - 1`` entries of each ring.

A context fetches a descriptor only while its completion ring has a free
entry that no earlier job of the context has reserved, and the job
reserves that entry at its fetch request. Its record, whatever its status,
therefore never waits for ring space. A full completion ring holds back
only the fetches of its own context, and it does not change the CYCLES
figure of any job, because CYCLES starts at the fetch request.

Descriptor
----------

A descriptor is 512 bytes, little-endian. Bit ``i`` of byte ``b`` is bit
``8b + i`` of the descriptor, which is how the ``VMD_D_*`` ranges are
numbered. Reserved bits are ignored and should be written as zero. Entries
for layers at or above LAYERS, UEs above the last layer's UE, antennas at or
above ANTENNAS and symbols outside SYMBOL_MASK are ignored.

============ ============= ===== ============================================
Byte offset  Field         Bits  Encoding
============ ============= ===== ============================================
0            TAG           32    Returned in the completion record
4            MODE          1:0   0 direct (LDL^H), 1 iterative (Richardson)
4            ITERS         4:2   Iterations in iterative mode, 1 to 4
4            WHITEN        5     1 whitens by the noise variances
4            BLOCK         7:6   Channel block: 0 is 1 PRB, 1 is 2, 2 is 4
5            TIME_MODE     0     0 hold per DMRS interval, 1 interpolate
5            EST_COUNT     3:1   DMRS estimates per block, 1 to 4
8            ANTENNAS      8     8 to 64 in steps of 8
9            LAYERS        8     1 to 16
12           PRB_START     9     First PRB of the carrier, 0 to 272
14           PRB_COUNT     9     PRBs, 1 to 273
16           SYMBOL_MASK   14    Bit ``s`` set: symbol ``s`` of the slot
                                 carries data for this job
24           SYMBOL_STRIDE 32    Bytes from one symbol's samples to the next
32           SAMPLE_BASE   64    Byte address of subcarrier 0 of symbol 0
40           CHANNEL_BASE  64    Byte address of the first channel record
48           SINR_BASE     64    Byte address of the first SINR record
64 + 2s      SYMBOL_CFG[s] 16    Per symbol ``s`` (0 to 13): estimate index
                                 in hold mode, interpolation weight in
                                 interpolation mode
96 + l/2     LAYER_MOD[l]  4     Layer ``l`` (0 to 15), low nibble for even
                                 ``l``: 1 QPSK, 2 16QAM, 3 64QAM, 4 256QAM
104 + l/2    LAYER_UE[l]   4     UE index of layer ``l``, same nibble order
128 + 8u     LLR_BASE[u]   64    Byte address of UE ``u``'s LLR stream (0 to 15)
256 + 4a     NOISE[a]      32    Noise variance of antenna ``a`` (0 to 63),
                                 UQ24.8 in sample LSB squared
============ ============= ===== ============================================

In hold mode, data symbol ``s`` uses estimate SYMBOL_CFG[s] of its block.
In interpolation mode (EST_COUNT 2), it uses
``H = H0 + w (H1 - H0)`` with ``w = SYMBOL_CFG[s] / 32768``, where H0 and
H1 are the block's estimates 0 and 1. A UE is a contiguous range of layers
with one modulation. The number of UEs is the UE index of layer LAYERS - 1
plus one. Qm is 2, 4, 6 and 8 for the modulation codes 1 to 4.

Validation
~~~~~~~~~~

The block checks a descriptor before it issues any read for the job. If a
rule fails, the job gets a completion record with status DESC_INVALID and
the code of the first failing rule in this order in DETAIL, and no other
memory access is made for it.

==== ============ ================================================================
Code Field        Rule
==== ============ ================================================================
1    MODE         MODE is 0 or 1
2    ITERS        In iterative mode, ITERS is 1 to 4 (ignored in direct mode)
3    BLOCK        BLOCK is 0, 1 or 2
4    TIME_MODE    Interpolation needs EST_COUNT equal to 2
5    EST_COUNT    EST_COUNT is 1 to 4
6    ANTENNAS     ANTENNAS is 8 to 64 and a multiple of 8
7    LAYERS       LAYERS is 1 to 16 and at most ANTENNAS
8    PRB          PRB_START is 0 to 272, PRB_COUNT is 1 to 273, and
                  PRB_START + PRB_COUNT is at most 273
9    SYMBOL_MASK  SYMBOL_MASK is nonzero
10   SYMBOL_CFG   For every symbol in the mask: in hold mode SYMBOL_CFG is below
                  EST_COUNT, in interpolation mode it is at most 32768
11   LAYER_MOD    LAYER_MOD is 1 to 4 for every layer below LAYERS
12   LAYER_UE     Layer 0 has UE 0, every next layer has the same UE as the
                  one before or the next UE, and all layers of a UE have the
                  same modulation
13   STRIDE       SYMBOL_STRIDE is at least
                  ``(PRB_START + PRB_COUNT) * 12 * ANTENNAS * 4``
14   UNSUPPORTED  The descriptor asks for a mode or an antenna count that this
                  build does not run (see the table below)
==== ============ ================================================================

Code 0 (NONE) never appears in a record. Note that the TIME_MODE rule comes
before the EST_COUNT rule, so an interpolating descriptor with EST_COUNT 0
fails with code 4.

A job of A antennas occupies copies of ``2^ceil(log2 A)`` PEs, at least 8,
so a build runs at most as many antennas as the largest power of two that
is not above PE_COUNT. Iterative mode needs 64 PEs, because the ITER pass
uses the array as 16 x 16. A descriptor that passes rules 1 to 13 and asks
for more than its build runs fails with UNSUPPORTED:

====================== ======== ===========================================
Build                  PE_COUNT Runs
====================== ======== ===========================================
``rtl/vmd_top.f``      64       Every descriptor that passes rules 1 to 13
``rtl/vmd_top_pe16.f`` 16       Direct mode at 8 and 16 antennas
====================== ======== ===========================================

Completion record
-----------------

A completion record is one 64-byte beat. Bytes not listed are zero.

=========== ============ ===== ===============================================
Byte offset Field        Bits  Meaning
=========== ============ ===== ===============================================
0           TAG          32    TAG of the descriptor
4           STATUS       8     Status code below
5           DETAIL       8     Field code for DESC_INVALID; for READ_ERROR
                               and WRITE_ERROR, bits 1:0 the response and
                               bits 3:2 the stream; zero otherwise
6           FLAGS        8     Bit 0: at least one item was pivot-flagged
8           DESC_INDEX   16    Descriptor ring index of the job
12          PIVOT_BLOCKS 32    Pivot-flagged items of the job
16          ERROR_ADDR   64    READ_ERROR: 64-byte aligned address of the
                               first failing beat; WRITE_ERROR: address of
                               the first data byte of the first failing
                               burst; zero otherwise
24          LLR_BYTES    32    LLR bytes written for the job
28          CYCLES       32    Cycles from the descriptor fetch request to
                               the last data write response
=========== ============ ===== ===============================================

==== ============ ==========================================================
Code Status       Meaning
==== ============ ==========================================================
0    OK           Every LLR and SINR write of the job has an OKAY response
1    DESC_INVALID Validation failed, DETAIL holds the field code
2    READ_ERROR   A sample or channel read returned SLVERR or DECERR
3    WRITE_ERROR  An LLR or SINR write returned SLVERR or DECERR
4    ABORTED      An abort stopped the job before its data writes finished
==== ============ ==========================================================

The stream codes in DETAIL are 0 descriptor, 1 channel, 2 data (samples)
and 3 write. LLR_BYTES counts the LLR bytes of the job's bursts that were
answered OKAY. For a job that completes OK it
equals the sum over its UEs of ``12 * layers_u * Qm_u * PRB_COUNT * D``,
where D is the number of set bits in SYMBOL_MASK. A byte counts once even
when its slice is run again after an abort of another context (see
Contexts). For a job that writes no data (DESC_INVALID, or READ_ERROR or
ABORTED before its first data write), CYCLES runs to the cycle in which
its record is ready to be written, which may be one record response
before the record's AW, so it is never zero.

Memory layouts
--------------

Antenna samples
~~~~~~~~~~~~~~~

An antenna sample is a 32-bit word with 16-bit signed I in bits 15:0 and Q
in bits 31:16. The samples of one RE are contiguous in antenna order
(ANTENNAS x 4 bytes). RE (symbol ``s``, carrier subcarrier ``k``) sits at
``SAMPLE_BASE + s * SYMBOL_STRIDE + k * ANTENNAS * 4``. Subcarrier ``k``
counts from subcarrier 0 of the carrier, so the job reads subcarriers
``12 PRB_START`` to ``12 (PRB_START + PRB_COUNT) - 1`` of every data symbol,
and several jobs can share one slot's sample buffer. SAMPLE_BASE and
SYMBOL_STRIDE may have any byte alignment.

Channel estimate records
~~~~~~~~~~~~~~~~~~~~~~~~

A job has ``ceil(PRB_COUNT / P)`` channel blocks for a block size of P
PRBs. Block ``b`` covers the job's PRBs ``bP`` to ``bP + P - 1``, and the
last block may be shorter. A channel record is one block and one DMRS
estimate: ANTENNAS rows of 64 bytes, in which row ``a`` holds layers 0 to 15
of antenna ``a`` as 32-bit I/Q words (layer ``l`` at byte ``4l``) and
entries at and above LAYERS are ignored. Records are consecutive by block
and then by estimate, so estimate ``e`` of block ``b`` starts at
``CHANNEL_BASE + (b * EST_COUNT + e) * ANTENNAS * 64``. CHANNEL_BASE may
have any byte alignment.

Noise variances
~~~~~~~~~~~~~~~

NOISE[a] is the noise variance of antenna ``a``, UQ24.8 (unsigned, 8
fraction bits) in units of the sample LSB squared. Only antennas 0 to
ANTENNAS - 1 count. With WHITEN clear, the job uses the mean variance of
its antennas. With WHITEN set, the job uses the smallest nonzero variance
N_min, and the block scales antenna ``a`` by ``sqrt(N_min / N_a)`` on both
the channel and the sample paths. An antenna whose variance is zero keeps
its full weight, because its samples carry no noise. The noise term is
zero only when every variance of the job is zero. The numerics chapter
gives the exact arithmetic.

LLR streams
~~~~~~~~~~~

LLRs are signed bytes from -127 to 127 with an LSB of 1/4, and a positive
LLR means that bit 0 is the more likely value. Each UE's stream is in codeword order: data
symbols in increasing order, then the job's subcarriers in increasing
order, then the UE's layers, then the Qm bits of the symbol. The chunk of
UE ``u`` for PRB index ``p`` (0-based within the job) and data-symbol index
``d`` (the number of data symbols before it in the mask) has
``12 * layers_u * Qm_u`` bytes and starts at

``LLR_BASE[u] + (d * PRB_COUNT + p) * 12 * layers_u * Qm_u``

LLR_BASE may have any byte alignment. Bytes outside the job's chunks are
never written, because the strobes of partial beats cover only the
chunk's bytes. LLRs of a pivot-flagged item are zero.

SINR records
~~~~~~~~~~~~

Each channel block has one 32-byte record at ``SINR_BASE + 32 b``: 16
signed 16-bit values, layer ``l`` at byte ``2l``, layers at and above
LAYERS zero. A value is ``10 log10`` of the block's mean linear SINR over
its data symbols in Q8.8 dB, where a pivot-flagged item counts as zero,
and a mean of zero reports -32768 (0x8000). The numerics chapter gives the
exact rounding. SINR_BASE may have any byte alignment.

Contexts
--------

The block serves up to CONTEXTS component carriers at once, one per
context. A context has its own register page, descriptor and completion
rings, enable and abort, interrupt causes and line, last-record registers,
counters, SLICE_PRBS and WEIGHT. The contexts share the read and write
ports, the job table and every compute unit. The block cuts each job into
slices of whole channel blocks and interleaves the slices of its contexts,
so that a long job of one carrier does not hold another carrier past its
slot. Descriptors, memory formats and every LLR, SINR and completion byte
are those of the job run alone. Slicing changes the timing and the CYCLES
field, nothing else.

Using one context
~~~~~~~~~~~~~~~~~

After reset every context is disabled and every SLICE_PRBS is 0. Software
that uses page 0 only therefore sees the block of interface version 1.0,
with these differences:

* VERSION reads 0x00020000.
* Offsets 0x068 and 0x06C of page 0, and the pages of the other contexts,
  are mapped.
* The interrupt is ``irq[0]``. The other lines stay low while their
  contexts are unused.
* A descriptor is fetched only while the completion ring has a free
  entry that no earlier job has reserved (see Rings). A full completion
  ring therefore stops DESC_CONS, where version 1.0 fetched further jobs
  and held them in the job table.
* An abort completes whether or not you consume records.

Bytes, records and counters are unchanged, and one context with
SLICE_PRBS 0 keeps the slot figures of version 1.0.

Slices
~~~~~~

A job is one slice when SLICE_PRBS is 0. Otherwise, with ``P`` the job's
block size in PRBs (1, 2 or 4), the slice length is SLICE_PRBS rounded up
to whole blocks

``L = P * ceil(SLICE_PRBS / P)``

and slice ``i`` covers the job's PRBs ``i L`` to
``min((i + 1) L, PRB_COUNT) - 1``. A job has ``ceil(PRB_COUNT / L)``
slices, and a job of at most ``L`` PRBs is one slice. Every slice is a
whole number of channel blocks, and the last one ends with the job's
last block, which may be shorter.

========= ===== ========== ==== ==========================================
PRB_COUNT Block SLICE_PRBS L    Slices, PRBs each
========= ===== ========== ==== ==========================================
273       1     16         16   17 of 16, then 1
68        1     16         16   4 of 16, then 4
10        2     3          4    4, 4, 2
10        4     5          8    8, then 2 (the job's short last block)
12        4     16         16   12 (the job is shorter than a slice)
20        1     0               20
========= ===== ========== ==== ==========================================

A slice runs as a job of its own PRBs, except that every PRB and block
index stays counted from the job's first PRB and every address uses the
job's PRB_COUNT. A slice reads the samples of carrier subcarriers
``12 (PRB_START + p)`` onward and the channel records of blocks ``b``, for
its job PRB indices ``p`` and block indices ``b``, and it writes the LLR
chunks of those ``p`` and the SINR records of those ``b`` at the addresses
given under Memory layouts. A channel block never spans two slices, so its
SINR record is the one of the whole job. The job's record is written once,
after its last slice, with PIVOT_BLOCKS, FLAGS and LLR_BYTES summed over
its slices and CYCLES from the job's descriptor fetch request to the
job's last data write response, which for a job that completes OK is
that of its last slice.

Scheduling
~~~~~~~~~~

The contexts share one descriptor fetch at a time. A context may fetch
when all of these hold:

* its CTRL.ENABLE is 1, it has no abort in progress and it is not halted,
* DESC_PROD differs from DESC_CONS,
* it has fewer than three jobs in flight, and every slice of its jobs
  has been picked (the job fetched last has left its context store),
* its completion ring has more free entries than it has jobs in flight,
* it has been at its fetch point in a cycle after reset or after its last
  fetch request.

Once every slice of its jobs has been picked, a context is at its fetch
point while either of these holds:

* some context has a slice ready, and in the order in which the next pick
  looks at the contexts (see below) this context comes before the first
  context that has one,
* no context has a slice ready, and either the slice picked last has
  issued the first sample read of its last channel block or has ended, or
  every picked slice has ended.

A picked slice has ended when it has finished its writes, has taken a
read error, has been cancelled by an error of an earlier slice of its
job, or has been ended by an abort of its context, whether or not it had
started computing. A slice
that runs again after an abort drain has not ended, and it must issue the
first sample read of its last channel block again. After reset every
context is at its fetch point through the second case.

The fetch request takes the context away from its fetch point in the
same cycle, even if a term above still holds, and the job then sits in
the context's store until its last slice is picked, so a context makes
one request per fetch point.

In the first case the context's next job is fetched in time to compete
for the next pick, which is also how an idle context that is next in
turn fetches at once. The second case is the point where the work in
hand ends, and with one context it is the first sample read of the job's
last channel block, as in version 1.0. A context whose last slice was
picked ahead of other contexts' slices therefore fetches its next
descriptor only when its turn comes near, and the CYCLES of its next job
do not include the wait for the slices picked before its last one.

Two exceptions apply to CYCLES:

* With a WEIGHT above 1 the pick looks first at the context that holds
  the turn while it has slices left in its turn. A context that has just
  picked its last slice is then at its fetch point through the first
  case, so its next job can continue the turn, and that job's CYCLES
  include the slices of the job before it that still compute (with
  SLICE_PRBS 0, the whole of that job).
* In the second case every context with an empty store is at its fetch
  point at once, and the contexts fetch one after another. A job fetched
  there waits for the slices that contexts ahead of it in the turn take,
  and its CYCLES include that wait.

The first case gives a fetch the lead of one slice. A slice shorter than
a descriptor fetch and its validation is not long enough, so the context
has no slice ready at the pick it was fetched for, and it waits for its
next turn.

Of the contexts that may fetch, the first after the context that fetched
last, in context order, fetches next. No fetch starts while an abort
drains the pipeline.

A context has a slice ready when its next job has been fetched and
validated, has slices left and has not failed, and the context has no
abort in progress. The job table has three entries shared by all
contexts, each holding one slice with its own copy of the descriptor. A
slice is picked into a free entry when no picked slice is waiting to
start computing and every slice that computes has issued its last channel
read request (the channel look-ahead point). The channel reads run two
channel blocks ahead of the array, so the pick comes about two blocks
before the computing slices end, and a context that has just posted work
competes for the very next slice. While nothing computes, a ready slice
is picked at once. Picked slices start computing in pick order.

The pick follows a turn. Let ``c`` be the context that holds the turn and
``n`` the slices it has taken in it. If ``c`` has a slice ready and ``n``
is below its WEIGHT, ``c``'s next slice is picked and ``n`` grows by one.
Otherwise the first context in the order ``c + 1``, ``c + 2``, and so on,
wrapping around and ending with ``c`` itself, that has a slice ready is
picked and takes the turn with ``n = 1``. With no slice ready nothing is
picked and the turn stays where it is. After reset the turn is held by
context ``CONTEXTS - 1`` and is used up.

Within a context, slices are picked in PRB order and jobs in descriptor
order, and the first slice of a job is picked after the last slice of the
job before it. A job posted to an idle context while other contexts
compute therefore starts computing within one slice period of the
computing context, plus two channel blocks, plus its descriptor fetch
from the doorbell to the end of validation, for WEIGHT 1 and one other
busy context. At 64 x 16, 13 data symbols,
1-PRB blocks and SLICE_PRBS 16 that is about 16 x 722 + 1,444 + 300, or
13,300 cycles.

Completion space
~~~~~~~~~~~~~~~~

A job reserves its completion entry at its descriptor fetch request. The
reservation ends when its record is written, or when the fetch ends
without counting the descriptor (a descriptor read error, or a fetch cut
off by an abort drain). Every record of a context, whether OK, an error,
DESC_INVALID or ABORTED, therefore has space when it is written, and a
slow consumer of one context's ring holds back only that context's
fetches.

Each context has at most three jobs in flight, as the block of version
1.0 had. In a run of short jobs they are the job being fetched, the job
computing and the job in write-back, so the fetch of job ``n + 2`` does
not wait for the record of job ``n``. A context also holds no more jobs
in flight than its completion ring has free entries, which limits a ring
of SIZE 1 to one job at a time.

For example, take a context with a completion ring of SIZE 2 (three
usable entries), CPL_PROD and CPL_CONS both 0, and software that does not
consume. Jobs 0, 1 and 2 are fetched, finding 3, 2 and 1 unreserved
entries, and job 3 is not fetched, because it would be a fourth job
in flight. When the record of job 0 is written, CPL_PROD becomes 1 and
two entries are free, both reserved by jobs 1 and 2, so job 3 still
waits. Jobs 1 and 2 complete without waiting, the ring is then full with
CPL_PROD 3, and DESC_CONS stays at 3 until you write CPL_CONS. An abort
of the context at that point completes at once, because it has no job in
flight.

Order
~~~~~

The block guarantees the following, and nothing else about order:

* Within a context, descriptors are fetched and counted in ring order,
  jobs are picked and completed in descriptor order, and every descriptor
  counted in DESC_CONS gets exactly one record, except after that
  context's fatal completion write error and after a reset.
* A record is written only after every data write of its job, in every
  run of its slices, has its response. No write of a job follows its
  record.
* Between two flushes, the slices of all contexts use the read port in
  pick order, and their LLR bursts, and their SINR bursts among
  themselves, use the write port in pick order. The SINR record of a
  block may go out ahead of LLR bursts of slices picked before it. The
  slices that run again after a flush keep their pick order and come
  ahead of every slice picked after the flush.

The order of fetches, records and interrupts of different contexts is
free, and so is the number of times a byte of a job is written before its
record: a slice that runs again writes its bytes again, with the same
values.

Where contexts meet
~~~~~~~~~~~~~~~~~~~

================================== ================================================
Resource or event                  Outcome
================================== ================================================
Descriptor fetch                   One at a time, in turn among the contexts that
                                   may fetch (see Scheduling)
Job table                          A free entry takes the slice chosen by the pick
                                   rule. The three entries may hold slices of
                                   three contexts
Read port                          Channel and sample reads follow pick order, and
                                   descriptor fetches come between them. A read
                                   error belongs to one slice and fails only its
                                   job
Write port                         LLR bursts follow pick order, and so do SINR
                                   bursts among themselves. The SINR record of a
                                   block may go out ahead of LLR bursts of slices
                                   picked before it. A completion record goes out
                                   ahead of the next chunk, one record at a time
Completion write                   Of the contexts whose oldest record is ready,
                                   the first after the context written last goes
                                   first. No record waits for ring space
Events of two contexts in one      Each lands in its own page in that cycle
cycle (records, abort done, fatal
halts)
Error in a slice                   Fails its job only (see Errors in a sliced job)
Abort of one context               Its unfinished jobs end ABORTED, and the slices
                                   of other contexts finish or run again (see
                                   Abort of one context)
Fatal halt of one context          Only that context halts, and the others go on
Reset                              Clears every context
Memory                             The buffers of the jobs in flight in every
                                   context must not overlap. A job's inputs must
                                   stay unchanged until its record is written,
                                   because a slice that runs again reads them
                                   again
================================== ================================================

Errors, abort and reset
-----------------------

================================== =====================================================
Event                              Outcome
================================== =====================================================
Invalid descriptor field           No reads for the job. Completion record with status
                                   DESC_INVALID and the field code, in order, counted in
                                   CNT_DESC_INV
Read error on sample or channel    The job's further reads are not issued, outstanding
data (SLVERR, DECERR)              beats are drained and discarded, its remaining passes
                                   are dropped, LLRs already written stay. Status
                                   READ_ERROR with the address. The job's later slices
                                   are cancelled (see Errors in a sliced job). Later
                                   jobs proceed
Write error on LLR or SINR data    No write burst of the job is issued after the
                                   cycle that follows the failing response. Status
                                   WRITE_ERROR after its outstanding responses
                                   return. The job's later slices are cancelled.
                                   Later jobs proceed
Read error on a descriptor         The context's fetching stops. DESC_CONS does not
                                   advance past the failing descriptor. The jobs of
                                   the context already fetched complete in order with
                                   their records, then the context halts:
                                   STATUS.HALTED, FATAL_CAUSE 1, FATAL_INDEX the
                                   failing ring index, IRQ FATAL, CTRL.ENABLE cleared.
                                   Other contexts go on
Write error on a completion record Fatal for the context. It halts at once:
                                   STATUS.HALTED, FATAL_CAUSE 2, FATAL_INDEX the
                                   completion ring index, IRQ FATAL, CTRL.ENABLE
                                   cleared. CPL_PROD does not advance. The context's
                                   jobs in flight are stopped as in an abort of the
                                   context but get no record. Other contexts go on
Pivot underflow in the solver      The item's LLRs and SINR are zero. The job completes
                                   with the pivot flag and count
Abort (CTRL.ABORT of a context     The context's fetching stops. If a slice of the
written 1)                         context is computing, outstanding reads drain,
                                   passes stop, W beats of issued bursts are sent and
                                   every response is collected. Then every job of the
                                   context in flight that has not finished its data
                                   writes completes with ABORTED, in order, and jobs
                                   that had finished them complete with their own
                                   status. STATUS.ABORT_DONE and IRQ ABORT_DONE are set
                                   and CTRL.ENABLE is cleared. The slices of other
                                   contexts finish or run again (see Abort of one
                                   context)
Abort of a context with no slice   Completes without a drain in the same way, once a
computing, or while idle           descriptor fetch of the context in flight has
                                   returned
Every noise variance zero          The noise term is zero. A rank-deficient channel then
                                   raises the pivot flag and the item's LLRs are zero
================================== =====================================================

An abort is in progress from the CTRL write until CTRL.ABORT reads 0. A
descriptor whose fetch was already requested when the abort was written
is counted in DESC_CONS and completed with ABORTED once it has been read,
unless a drain cuts its fetch off (see Abort of one context). The records
of an abort have their
completion entries reserved, so an abort finishes whether or not you
consume records. While an abort is in progress, writes of ENABLE and of
ABORT of that context have no effect.

STATUS.ABORT_DONE stays set until you write CTRL.ENABLE to 1. After a fatal
halt, writing CTRL.ENABLE to 1 clears HALTED, FATAL_CAUSE and FATAL_INDEX
and fetching resumes at DESC_CONS. After a descriptor read error, the failing
descriptor is fetched again. After a completion write error, the jobs that
were stopped without a record have been counted in DESC_CONS, so you must
account for them in software. Those jobs are stopped as in an abort and
never run again, and the context fetches only once all of them have
ended, even if you write CTRL.ENABLE to 1 before that.

Errors in a sliced job
~~~~~~~~~~~~~~~~~~~~~~

A read error on a slice's samples or channel records, or a write error on
its LLR or SINR writes, fails the slice's job in the cycle it is reported.
From then on:

* no further slice of the job is picked, and the job leaves its context
  store, so the context can go on with its next descriptor,
* the job's slices in the job table with a higher first PRB are
  cancelled: their reads are not issued, their reads in flight are
  drained and discarded, their remaining passes are dropped, and none of
  their write bursts is issued after the cancel,
* the failing slice behaves as a failing job (table above), and the job's
  slices with a lower first PRB run to their end.

The job's record is written in the context's order once every slice of the
job in the job table has ended. It carries the first error reported for
any slice of the job, with its address (for two in one cycle, the error of
the slice with the lower first PRB), and LLR_BYTES counts the bytes of
every slice of the job answered OKAY. A read error is reported before a
later slice of its job has written anything, so after a read error the
cancelled slices write no byte. A write error comes with a write response,
by which time a later slice may have issued bursts, and those bursts are
written. Every byte written by a failed job equals the byte of the whole
job.

An error fails one job and never an earlier or later job of its context.
For example, take one context with SLICE_PRBS 0 and three jobs in flight,
job 0 in write-back, job 1 computing and the descriptor of job 2 being
fetched. A sample read of job 1 returns SLVERR. Job 1 issues no further
reads, its reads in flight drain and it completes with READ_ERROR and the
address. Job 0 completes with its own status, and job 2 is validated,
computed and completed as it would have been without the error. The three
records are written in the order 0, 1, 2.

Abort of one context
~~~~~~~~~~~~~~~~~~~~

When you write CTRL.ABORT of context A, A stops fetching at once. If a
slice of A is computing, that is, it has been started and has not yet had
every write response, the whole pipeline drains as in the table above,
and no slice is picked and no descriptor fetched for any context until the
flush that ends the drain.

A slice finishes its data writes when the block closes it, which happens
once its last write burst has been issued (its AWVALID has risen), in the
same cycle or a few cycles later. Its write responses may still be outstanding, and the drain
collects them. The drain starts a few cycles after the CTRL write, and no
slice is closed from then on. A slice that has issued every write burst
but has not been closed when the drain starts has not finished its data
writes, so it is ended if it belongs to A and started again otherwise.
Because these windows are a few cycles long, an abort written close to a
slice's last write burst or to a descriptor read may give either outcome,
and the records and DESC_CONS tell which one it was.

At the flush the slices in the job table end as follows:

================================ =================================================
Slice                            Outcome
================================ =================================================
Of A                             It ends. Its job completes with ABORTED, or with
                                 its own error status if it had already failed
Of another context, closed       It is complete: its figures count, and if it was
before the drain started         its job's last slice, the job's record is written
Of another context whose job has It ends. Its LLR bytes answered OKAY count, and
failed                           the job's record carries its error
Of another context, every other  It starts again from its first PRB as soon as the
                                 flush ends, in its pick order and ahead of any new
                                 pick. Its earlier run counts for nothing
================================ =================================================

Every job of A that has not finished its data writes then completes with
ABORTED, in A's order: the jobs with slices in the job table, the job in
A's context store and a job whose descriptor has been read. Its
LLR_BYTES counts the bytes of its slices answered OKAY up to the flush,
including the responses that the drain collects, and its CYCLES
ends at its last data write response, or, if it wrote no data, in the
cycle in which its record is ready to be written. A job of A whose slices all finished, or that has DESC_INVALID or
an earlier error, completes with its own status. The slices of the other
contexts start again without waiting for A's records. When A's last
record is written, A's STATUS.ABORT_DONE and IRQ ABORT_DONE are set and
its CTRL.ENABLE is cleared.

A descriptor fetch in progress when the drain starts, of any context, is
completed only if its read was issued on the bus (its ARVALID had risen)
before the drain started. Its descriptor then arrives during the drain and is counted in
DESC_CONS, and a job of A completes with ABORTED. Otherwise the flush cuts
the fetch off. The descriptor is not counted, it gets no record and its
completion entry is no longer reserved. A cut-off descriptor of A is
fetched when you next enable A, and one of another context is fetched
again after the drain. Read DESC_CONS to see which of the two happened.

If no slice of A is computing, nothing drains. A's unfinished jobs
complete with ABORTED once a descriptor fetch of A in flight has
returned, and the other contexts are not disturbed.

For example, take context A with SLICE_PRBS 0 and three short jobs in
flight. Job 0 has issued all of its write bursts, has been closed and
waits for their responses, job 1 computes and job 2 has been fetched and
waits to start computing. You write CTRL.ABORT of A. Because job 1
computes, the pipeline drains, and job 0 gets its write responses during
the drain and completes with its own status. Job 1 completes with
ABORTED, with LLR_BYTES counting its bytes answered OKAY up to the flush,
and job 2 completes with ABORTED and LLR_BYTES 0. The three records go
into the entries that the jobs reserved, in the order 0, 1, 2, and then
STATUS.ABORT_DONE is set. DESC_CONS has counted all three jobs, so when
you write CTRL.ENABLE to 1, A fetches its next descriptor. A slice of
another context that was computing runs again after the flush.

Had job 0 issued its last write burst without being closed when the drain
started, it would complete with ABORTED, with every byte written. Had job
2's descriptor still been on its way, it would complete with ABORTED if
its read was issued before the drain, and otherwise the flush would cut
its fetch off, DESC_CONS would stop at job 2's index, and only records 0
and 1 would be written before STATUS.ABORT_DONE.

A slice that starts again reads the same inputs and writes the same bytes
at the same addresses, and only its last run adds to its job's record, so
the jobs of the other contexts complete once, with the bytes and records
they would have had without the abort. Their CYCLES include the drain and
the second run. Every context whose CTRL.ABORT reads 1 in the cycle of a
flush is treated as aborting by that flush. A context whose ABORT is
written after the flush starts a drain of its own, if it needs one, once
the first drain has ended.

Reset
~~~~~

The block has one clock domain and one reset. ``rst_n`` goes through a
reset synchronizer inside the block, and every flop then resets
synchronously. Reset returns every register of every page to its reset
value, empties the job table, the context stores, the job records and
every buffer, and drops every transaction in flight on both AXI ports.
A job counted in DESC_CONS before the reset gets no record, even if its
record write was in flight. Every context must be programmed again. Memory is not touched by the reset itself, but a write burst
that was in flight may have been partly written. Because transactions in
flight are lost, the interconnect and the memory behind the master must be
reset together with the block. Keep ``rst_n`` low for at least 8 cycles.

While ``rst_n`` is low, and in the cycle in which it rises, the block
accepts no transfer on any port: ``s_axil_awready``, ``s_axil_wready``,
``s_axil_arready``, ``m_axi_rready`` and ``m_axi_bready`` are low and
``s_axil_bvalid``, ``s_axil_rvalid``, ``m_axi_arvalid``,
``m_axi_awvalid`` and ``m_axi_wvalid`` are low. Every line of ``irq`` is
low. An
AXI4-Lite access presented in the first cycle after the rising cycle
completes normally, although the slave may hold its ready low for a few
cycles while the synchronized reset ends.

Requests that meet
------------------

Where two requests meet on one register bit in one cycle, the rules below
decide. The general rule is that a hardware event wins over a software write
to the same bit, and that an event is never lost.

======================================== ================================================
Case                                     Outcome
======================================== ================================================
IRQ_STATUS bit cleared by a write in     The bit stays set
the cycle an event sets it
Counter cleared by CNT_CLEAR in the      The counter takes the increment (the event is
cycle it increments                      counted after the clear)
CTRL.ENABLE written 1 in the cycle a     The block halts and ENABLE, HALTED and the
fatal error halts the block              fatal fields show the halt
CTRL.ENABLE written 1 in the cycle an     The write has no effect, because the abort is
abort completes                          still in progress. ABORT_DONE is set and ENABLE
                                         ends 0
CTRL written with ENABLE and ABORT both  The abort starts and ENABLE ends 0
set
AXI4-Lite read and write reaching one    The read returns the value before the write. A
register in one cycle                    write takes effect when its B response becomes
                                         valid. A read accepted before the first cycle
                                         in which BVALID is high for the write returns
                                         the old value, and a later one the new value.
                                         That cycle is at the earliest the second after
                                         the write's last handshake, and never before
                                         the previous write's B response has been
                                         accepted
DESC_PROD written while the scheduler    The scheduler sees the old or the new value.
reads it                                 Either order is correct, because a newly posted
                                         descriptor is then fetched later
CPL_CONS written while the block tests   The block sees the old or the new value. A
for free completion space                fetch waits at most one cycle longer
DESC_BASE, DESC_SIZE, DESC_CONS,         Ignored with OKAY while CTRL.ENABLE is 1 or
CPL_BASE, CPL_SIZE or CPL_PROD written   STATUS.BUSY is 1
while enabled or busy
DESC_PROD and CPL_CONS written at any    Taken modulo the ring size
time
Descriptor ring empty (DESC_PROD equal   No fetch
to DESC_CONS)
Completion ring full                     The context's fetches wait and its records do
                                         not, see Rings
Abort written in the cycle a job         The job completes with its own status,
finishes its data writes                 because the drain starts later (see Abort of
                                         one context)
Abort of a context written in the cycle  The slice's figures count. Its job completes
one of its slices finishes its data      with its own status if this was its last
writes                                   slice, otherwise with ABORTED
Abort of a context in the cycle a slice  The slice is complete and is not run again
of another context finishes its data
writes
Abort of a context whose descriptor      Both complete in one cycle: ABORT_DONE and
read returns an error                    HALTED are set, with FATAL_CAUSE 1 and the
                                         failing index, both interrupt causes are set
                                         and ENABLE ends 0
Abort of a context written before its    The fetch is cancelled: the descriptor is not
fetch request or in the cycle of the     counted, gets no record and is fetched when you
request                                  next enable the context. An abort written in a
                                         later cycle lets the descriptor be read and
                                         counted, and the job completes ABORTED
CTRL.ABORT of a second context written   Served by that drain if written before its
while a drain for another is in progress flush, otherwise by a drain of its own after
                                         the first has ended
Errors reported for two slices of one    The record carries the error of the slice with
job in one cycle                         the lower first PRB
Oldest records of two contexts ready in  The first context after the one written last,
one cycle                                in context order, goes first
Two contexts able to fetch in one cycle  The first context after the one that fetched
                                         last fetches first
SLICE_PRBS written in the cycle of the   The job is sliced by the old value
context's fetch request
WEIGHT written in the cycle of a pick    The pick uses the old value
======================================== ================================================

A write of DESC_PROD that makes more than ``2^SIZE - 1`` entries appear
posted, or that moves it backwards past DESC_CONS, is a software error. The
block then fetches from DESC_CONS until the indices are equal again.
