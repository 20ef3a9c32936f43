Registers
=========

The block is configured through an APB4 slave with a 12-bit byte address
and 32-bit data. Every register is one aligned 32-bit word. Bits not
listed in a register's table read as 0 and ignore writes. The register
map is kept in one table, ``sw/lgm_regs.csv``. Running
``python3 sw/gen_regs.py`` writes the C header ``sw/lgm_regs.h`` (offsets,
reset values, field shifts and masks) and the SystemVerilog package
``rtl/csr/lgm_regs_pkg.sv`` (offsets), and both generated files are
committed.

Bus behaviour
-------------

A write completes in its first access cycle (PREADY high with PENABLE).
A read takes one wait state: PREADY is low in the first access cycle and
high in the second, and the value returned is the register's value in
the first access cycle. PREADY stays low while the block is in reset, as
given under Reset in :doc:`interface`.

An access to an address that is not in the map, including any address
with ``PADDR[1:0]`` nonzero, completes with PSLVERR high. Such a read
returns 0 and such a write changes nothing. A write to a read-only
register is ignored without an error. PSTRB selects the byte lanes that
a write changes, on every writable register (RW, W1C and counters). A
CTRL action bit or a FLAGS bit takes effect only when its byte lane is
strobed. PPROT is not decoded.

Control and status
------------------

.. list-table::
   :header-rows: 1
   :widths: 8 14 8 12 58

   * - Offset
     - Name
     - Access
     - Reset
     - Meaning
   * - 0x000
     - ID
     - RO
     - 0x4C474D31
     - Block identifier, ASCII "LGM1"
   * - 0x004
     - PARAMS
     - RO
     - 0x0C100C48
     - Build parameters, see below (reset shown for the default build)
   * - 0x008
     - CTRL
     - RW
     - 0x00000000
     - Enable and actions, see below
   * - 0x00C
     - STATUS
     - RO
     - 0x00000001
     - Sequencer state, see below (value after reset with no traffic)
   * - 0x010
     - FLAGS
     - W1C
     - 0x00000000
     - Sticky event flags, see below
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0x00000000
     - [12:0] interrupt enable, one bit per FLAGS bit

.. list-table:: PARAMS fields
   :header-rows: 1
   :widths: 12 22 66

   * - Bits
     - Field
     - Value
   * - [3:0]
     - NUM_CHAINS
     - Receive chains of the build
   * - [6:4]
     - NUM_STREAMS
     - Streams of the build
   * - [11:8]
     - LOG2_MAX_TONES
     - ceil(log2(MAX_TONES))
   * - [20:16]
     - NUM_RUS
     - RU entries per table used by the build
   * - [27:24]
     - LOG2_WBUF_TONES
     - ceil(log2(WBUF_TONES))

.. list-table:: CTRL fields
   :header-rows: 1
   :widths: 8 14 78

   * - Bit
     - Field
     - Behaviour
   * - 0
     - ENABLE
     - Descriptors are accepted only while this bit is 1. Reset 0. After
       a write that sets the bit completes in cycle W, a waiting
       descriptor is accepted in cycle W + 1, unless a flush or soft reset
       is in progress, a descriptor was accepted in cycles W - 2 to W, or
       one of the waits given in the interface specification under
       Packets, tags and order applies. After a write that clears the bit
       completes in cycle W, a descriptor can still be accepted in cycle
       W, and none is accepted from cycle W + 1 on. Clearing the bit stops
       nothing else, so every packet already accepted runs to its end.
   * - 1
     - SOFT_RESET
     - Writing 1 holds the datapath in soft reset for 4 cycles, starting
       in the cycle after the write. Writing 1 again during a soft reset
       restarts the 4 cycles. Reads as 0.
   * - 2
     - FLUSH
     - Writing 1 sends one flush request to the sequencer in the cycle
       after the write. Reads as 0.

.. list-table:: STATUS fields
   :header-rows: 1
   :widths: 12 22 66

   * - Bits
     - Field
     - Meaning
   * - [0]
     - IDLE
     - No packet in flight and no weight build running. A build, discarded
       or not, runs until its end of job reaches the weight store, so IDLE
       is clear while either bank is WRITING, and a counter read after IDLE
       reads 1 includes every event of the builds
   * - [1]
     - FLUSH_BUSY
     - A flush is in progress
   * - [2]
     - SOFT_RESET_BUSY
     - A soft reset is in progress
   * - [6:4]
     - CONTEXTS
     - Packet contexts in use (0 to 4). A descriptor taken in cycle E is
       counted from the read whose first access cycle is E + 4
   * - [9:8]
     - BANK0_STATE
     - Weight bank 0: 0 FREE, 1 WRITING, 2 READY, 3 LIVE
   * - [11:10]
     - BANK1_STATE
     - Weight bank 1, same coding

Flags and interrupt
-------------------

A FLAGS bit is set by its event and stays set until you write 1 to it.
``irq_o`` is the level ``|(FLAGS & IRQ_ENABLE)``.

.. list-table:: FLAGS bits
   :header-rows: 1
   :widths: 6 22 72

   * - Bit
     - Name
     - Set by
   * - 0
     - DESC_ERROR
     - A malformed descriptor (malformed types 0 to 4)
   * - 1
     - CHEST_FRAMING
     - An estimate framing error (malformed types 5 to 9)
   * - 2
     - DATA_FRAMING
     - A data framing error or timeout (malformed types 10 to 13)
   * - 3
     - BEAT_DROPPED
     - An estimate or data beat dropped for an unknown tag
   * - 4
     - TRIP
     - A channel-change detector trip
   * - 5
     - SATURATION
     - A saturation in any unit
   * - 6
     - ILL_COND
     - An ill-conditioned tone
   * - 7
     - INV_INVALID
     - A tone with an invalid inversion
   * - 8
     - BANK_READ_INVALID
     - A weight read of a bank that is not readable, or beyond its
       watermark
   * - 9
     - FLUSH_DONE
     - Completion of a flush
   * - 10
     - LATE_BUILD
     - A long-delay build not ready at its window's first packet
   * - 11
     - SINR_DROPPED
     - A SINR summary beat dropped
   * - 12
     - COUNTER_SATURATED
     - An event that found its counter at 0xFFFFFFFF

Thresholds
----------

Every register in this group is copied into a packet's context when the
packet's descriptor is accepted.

.. list-table::
   :header-rows: 1
   :widths: 8 14 12 66

   * - Offset
     - Name
     - Reset
     - Fields and meaning
   * - 0x020
     - PIVOT_LIMIT
     - 0x0000AC00
     - [15:0] limit of the condition estimate at or above which a tone is
       flagged ill-conditioned, uf16 (:doc:`arith_inv`, Condition
       estimate). The reset value is 2,048, which flags every tone of the
       accuracy sweep at condition number 100 and above and none at 10.
       The estimate of a tone with one active stream lies within 2^-12 of
       1.0, so at a limit of 1.0 (``0x8000``) such a tone is flagged
       depending on its power. A limit of 0 flags every tone.
   * - 0x024
     - DET_FLOOR
     - 0x00002000
     - [15:0] determinant floor of the 2x2 inversions, uf16. Reset 2^-24.
   * - 0x028
     - LOAD_FLOOR
     - 0x00000400
     - [31:0] diagonal loading floor, unsigned Q30 of the normalized Gram
       units. Reset 2^-20. It loads P only, and the condition estimate works
       on the unloaded Gram matrix P0.
   * - 0x02C
     - NOISE_FLOOR
     - 0x00000F01
     - [7:0] mantissa, [11:8] exponent, noise-variance format. Reset m = 1,
       e = 15, the smallest nonzero variance.
   * - 0x030
     - CORR_THRESH
     - 0x0000E666
     - [15:0] detector threshold T on the squared normalized correlation,
       unsigned Q0.16. Reset 0.9.
   * - 0x034
     - GAIN_WINDOW
     - 0x20000800
     - [15:0] gain_min and [31:16] gain_max of the detector, bounds on
       ``|alpha|^2`` in unsigned Q4.12. Reset 0.5 and 2.0.
   * - 0x038
     - SNR_WINDOW
     - 0x00002000
     - [15:0] largest noise-variance ratio the detector accepts, unsigned
       Q4.12. Reset 2.0.
   * - 0x03C
     - SINR_CLAMP
     - 0x0C800200
     - [11:0] sinr_min and [27:16] sinr_max, 12-bit SINR float. Reset 2^-7
       and 2^14.
   * - 0x040
     - ILL_DERATE
     - 0x00000040
     - [7:0] derate of ill-conditioned tones, derated SINR = SINR *
       ILL_DERATE / 256, then limited for the LLRs as the demapper
       arithmetic gives. Reset 64 (one quarter).
   * - 0x044
     - LLR_SCALE
     - 0x00000100
     - [15:0] LLR scale, unsigned Q8.8. Reset 1.0.
   * - 0x048
     - LD_INTERVAL
     - 0x00000000
     - [7:0] long-delay build interval in cycles per tone. 0 selects Nw. A
       write of 1 is stored as 2, the shortest interval.
   * - 0x04C
     - DATA_TIMEOUT
     - 0x00002000
     - [15:0] data idle timeout in cycles, 0 disables it. The reset value
       of 8,192 cycles is 15.4 us at 533 MHz. A write leaves the timeout of
       every packet already accepted unchanged, also of one whose data is
       open. If the newest data beat of an open packet is taken in cycle T
       and no further beat with the packet's tag is presented, the timeout
       expires at the end of cycle T + DATA_TIMEOUT, and the packet is
       closed on that beat once the data FIFO has room. With
       ``m_axis_llr_tready`` high, no earlier tone waiting in the data
       FIFO, and the packet's tones admitted without waiting (its bank
       READY or LIVE and, for a reuse packet, its verdict known), that beat
       leaves ``m_axis_llr`` with TLAST in cycle T + DATA_TIMEOUT + 36.

RU tables
---------

Table t (0 to 3) entry i (0 to 15) is at 0x100 + 0x40 * t + 4 * i. All
entries reset to 0 (invalid). A descriptor selects one table, and its
packet keeps a copy of that table taken when the descriptor is accepted.
Entries at and above NUM_RUS read as 0 and ignore writes.

.. list-table:: RU entry fields
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - [11:0]
     - START
     - First tone of the RU
   * - [23:12]
     - LENGTH_M1
     - Tones in the RU minus one
   * - [25:24]
     - STREAMS_M1
     - Streams of the RU minus one
   * - [29:26]
     - BITS_M1
     - Bits per symbol minus one
   * - [31]
     - VALID
     - Entry in use

A write transfer to any entry of a table, strobed or not and even one
that leaves the value unchanged, ends weight reuse of every bank built
under that table. The interface specification gives the rule under
Weight policy. No count is kept, so the rule holds for any number of
writes.

Counters
--------

Every counter is 32 bits, resets to 0 and saturates at 0xFFFFFFFF. An
event that finds its counter at 0xFFFFFFFF is lost and sets
FLAGS.COUNTER_SATURATED. A write sets the counter to the written value
(by byte lane), so you clear a counter by writing 0.

.. list-table::
   :header-rows: 1
   :widths: 16 26 58

   * - Offset
     - Name
     - Counts
   * - 0x200
     - CNT_PACKETS
     - Descriptors accepted
   * - 0x204
     - CNT_TONES_OUT
     - LLR beats output
   * - 0x208 + 4n
     - CNT_ERASURES[n]
     - Erased tones with reason code n + 2 (n = 0 to 7, reasons 2 to 9)
   * - 0x228 + 4n
     - CNT_MALFORMED[n]
     - Malformed-input cases of type n (n = 0 to 13, table below)
   * - 0x260
     - CNT_CHEST_DROPPED
     - Estimate beats dropped for an unknown tag
   * - 0x264
     - CNT_DATA_DROPPED
     - Data beats dropped for an unknown tag
   * - 0x268
     - CNT_TRIPS
     - Detector trips
   * - 0x26C
     - CNT_FIFO_STALLS
     - Cycles with data TVALID high and TREADY low because the data FIFO is
       full. Cycles in which TREADY is low for another reason (intake
       disabled, a beat waiting for its descriptor, a soft reset) are not
       counted.
   * - 0x270
     - CNT_ILL_COND
     - Tones flagged ill-conditioned when preprocessing inverts them (once
       per inverted tone, so reuse packets add nothing)
   * - 0x274
     - CNT_LATE_BUILDS
     - Long-delay builds not ready at the window's first packet
   * - 0x278
     - CNT_SINR_DROPPED
     - SINR summary beats dropped
   * - 0x27C
     - CNT_BANK_READ_INVALID
     - Weight reads of an unreadable bank or beyond the watermark. Tones
       erased with reason 3, 4 or 5 before equalization read no word (interface
       specification, Weight reads)
   * - 0x280
     - CNT_INV_INVALID
     - Tones whose inversion is invalid, counted like CNT_ILL_COND
   * - 0x284 + 4n
     - CNT_SAT[n]
     - Cycles with a saturation in unit n (n = 0 to 6, table below)

A read shows a port event from a fixed cycle on. Call E the cycle of the
event at the ports. A read whose first access cycle is the one given
below or later includes the event, and a read that starts earlier does
not. The FLAGS bit that the event sets shows it from the same cycle, and
``irq_o`` rises in that cycle when the bit is enabled.

.. list-table:: Counter timing
   :header-rows: 1
   :widths: 50 32 18

   * - Event in cycle E
     - Counters
     - First read
   * - Descriptor handshake
     - CNT_PACKETS
     - E + 2
   * - Handshake of a malformed descriptor
     - CNT_MALFORMED[0] to [4]
     - E + 5
   * - Handshake of a beat dropped for an unknown tag
     - CNT_CHEST_DROPPED, CNT_DATA_DROPPED
     - E + 2
   * - End of an estimate stream with a framing error: the handshake of
       its TLAST beat, or its close by a later tag
     - CNT_MALFORMED[5] to [9]
     - E + 2
   * - Handshake of a data beat with a wrong index, or with TLAST before
       the symbol's last tone
     - CNT_MALFORMED[10], [11]
     - E + 2
   * - Close of a data packet by a later tag, or by the timeout
     - CNT_MALFORMED[12], [13]
     - E + 2
   * - Cycle with data TVALID high and TREADY low for a full data FIFO
     - CNT_FIFO_STALLS
     - E + 2
   * - First cycle in which an LLR beat is presented
     - CNT_TONES_OUT, CNT_ERASURES
     - E

The interface specification gives the cycle in which a later tag closes
an estimate or data packet (Packets, tags and order). An estimate packet
that a later tag closes before any beat of its own is closed when ingest
takes its job, which no port shows. A data packet that the timeout closes
after its newest beat was taken in cycle T is closed in cycle
T + DATA_TIMEOUT + 1, or later while the data FIFO is full. The closing
beat that a soft reset adds to an open LLR packet is not a tone and counts
in neither CNT_TONES_OUT nor CNT_ERASURES. The other counters follow
events inside the block that no port shows.

.. list-table:: Malformed-input types
   :header-rows: 1
   :widths: 8 92

   * - Type
     - Case
   * - 0
     - Tone count 0 or too large
   * - 1
     - Chain mask zero
   * - 2
     - Reserved policy
   * - 3
     - Tag of a packet in flight
   * - 4
     - RU table invalid
   * - 5
     - Estimate tone index out of order
   * - 6
     - Estimate tone index past the tone count
   * - 7
     - Estimate TLAST early
   * - 8
     - Estimate beats after the tone count
   * - 9
     - Estimate TLAST missing
   * - 10
     - Data tone or symbol index wrong
   * - 11
     - Data TLAST early
   * - 12
     - Data TLAST missing
   * - 13
     - Data idle timeout

.. list-table:: Saturation units
   :header-rows: 1
   :widths: 8 92

   * - Unit
     - Block
   * - 0
     - lgm_ingest
   * - 1
     - lgm_gram
   * - 2
     - lgm_inv4
   * - 3
     - lgm_wgen
   * - 4
     - lgm_track
   * - 5
     - lgm_eq
   * - 6
     - lgm_demap

Ordering rules
--------------

An event is applied at the clock edge that ends the cycle in which the
unit reports it, the same edge at which an APB write completing in that
cycle takes effect. The following rules decide the cases where the two
meet:

* A counter written in the cycle of one of its events takes the written
  value plus one, saturated as above. The event finds the written value
  (merged by byte lane), so it is lost and sets FLAGS.COUNTER_SATURATED
  only when that value is 0xFFFFFFFF. A write of 0xFFFFFFFE in the cycle
  of an event leaves 0xFFFFFFFF without setting the flag, and a write of
  0xFFFFFFFF sets the flag only when an event meets it.
* A FLAGS bit cleared by a write in the cycle of one of its events stays
  set.
* A read returns the value in its first access cycle, so an event in
  that cycle or later is not included.
* A packet copies the thresholds and its RU table when its descriptor is
  accepted. An APB write that completes in that same cycle is not seen by
  that packet and applies from the next descriptor.

A soft reset changes no register, counter or flag, and APB accesses
complete normally during it. ``rst_ni`` returns every register, counter
and flag to its reset value.
