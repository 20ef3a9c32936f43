Loge-MMSE interface specification
=================================

Loge-MMSE is a linear MMSE MIMO detector for one receiver of a wideband
OFDM access point. It takes channel estimates from the channel estimator,
data tones from the FFT and a descriptor for every packet, and delivers
saturating max-log LLRs to the LDPC decoder, one tone per clock. It
handles up to 8 receive chains, 4 spatial streams, 4,096 tones per symbol
and 16 resource units (RUs) per packet. This document specifies what you
see at the ports and registers. The arithmetic behind the LLRs is given
bit for bit in the datapath chapters (:doc:`arith_front`,
:doc:`arith_inv`, :doc:`arith_wgen`, :doc:`arith_back`,
:doc:`arith_track` and :doc:`arith_common`), and the register map in
:doc:`registers`.

The whole block runs on one clock, ``clk``, at 533 MHz, APB included.
``rst_ni`` is an active-low asynchronous reset, released inside the block
through a two-flop synchronizer, so the block leaves reset on the second
rising edge after ``rst_ni`` rises.

Parameters
----------

============== ======= ================================== ==============================
Parameter      Default Meaning                            Legal values
============== ======= ================================== ==============================
NUM_CHAINS     8       Receive chains processed           1 to 8
NUM_STREAMS    4       Spatial streams processed          1 to 4, at most NUM_CHAINS
MAX_TONES      4096    Largest tone count of a packet     Power of two, 16 to 4096
NUM_RUS        16      RU table entries used              1 to 16
WBUF_TONES     4096    Depth of each weight bank in tones Power of two, 16 to MAX_TONES
============== ======= ================================== ==============================

``lgm_top`` checks these rules at elaboration and stops an illegal build
with a ``$fatal`` message that names the parameter, and the units check
their own parameters with ``$error``. Verilator reports these messages as
the warnings USERFATAL and USERERROR, so if you build with ``-Wno-fatal``,
add ``-Werror-USERFATAL -Werror-USERERROR``. Streams above ``NUM_CHAINS``
could never be used, because an RU with more streams than active chains is
a descriptor error. A tone count above ``WBUF_TONES`` is also a descriptor
error, so a build with ``WBUF_TONES`` below ``MAX_TONES`` takes packets of
up to ``WBUF_TONES`` tones, and bank depth above ``MAX_TONES`` would never
be written. Both tone limits are powers of two because PARAMS reports them
as base-2 logarithms.

Port widths do not depend on the parameters. Lanes at and above
``NUM_CHAINS`` or ``NUM_STREAMS`` are ignored on inputs and driven to zero
on outputs. Chain-mask bits at and above ``NUM_CHAINS`` enable nothing and
are not refused, but they take part in the reuse match of Weight policy,
so a reuse packet whose mask differs from the live bank's only in those
bits falls back to compute-now.

Ports
-----

==================== ===== ===== ================================================
Port                 Dir   Width Content
==================== ===== ===== ================================================
clk                  in    1     Clock
rst_ni               in    1     Asynchronous reset, active low
s_axis_desc_*        in    128   Packet descriptor (TVALID, TREADY, TDATA)
s_axis_chest_*       in    1024  Channel estimate, one tone per beat (TUSER 16, TLAST)
s_axis_data_*        in    256   Data tone, one tone per beat (TUSER 60, TLAST)
m_axis_llr_*         out   384   LLRs, one tone per beat (TUSER 44, TLAST)
m_axis_sinr_*        out   64    SINR summary, one RU per beat (TLAST)
psel ... pslverr     APB   32    APB4 slave, 12-bit address
irq_o                out   1     Level interrupt
==================== ===== ===== ================================================

Every AXI4-Stream port follows the AXI4-Stream rules: a transfer happens
on a rising edge with TVALID and TREADY high, and once TVALID is high the
sender holds it and the payload until the transfer. TREADY may depend on
TVALID.

Descriptor
~~~~~~~~~~

=========== ===================================================================
Bits        Field
=========== ===================================================================
[12:0]      Tone count, 1 to MAX_TONES
[20:13]     Receive-chain mask, bit r enables chain r
[116:21]    Noise variance of chain r at bit 21 + 12r: [7:0] mantissa m,
            [11:8] exponent e
[118:117]   RU table select (0 to 3)
[120:119]   Weight policy: 0 recompute, 1 short delay, 2 long delay, 3 reserved
[122:121]   Reuse window Nw: 0 is 2, 1 is 4, 2 is 8, 3 is 16 packets
[126:123]   Packet tag
[127]       Reserved, ignored
=========== ===================================================================

Channel estimates
~~~~~~~~~~~~~~~~~

TDATA holds the 8 x 4 channel matrix of one tone. Entry (chain r, stream
s) is the 32-bit word at bit 32(4r + s), with I in the low 16 bits and Q
in the high 16 bits, both signed Q15. TUSER[11:0] is the tone index and
TUSER[15:12] the packet tag. A packet sends its tones in increasing order
from 0 to tone count - 1, with TLAST on the last.

Data tones
~~~~~~~~~~

TDATA holds the eight receive samples y of one tone, chain r at bit 32r,
I low, signed Q15. TUSER carries:

========= ================================================================
Bits      Field
========= ================================================================
[11:0]    Tone index
[23:12]   Symbol index
[27:24]   Packet tag
[43:28]   Common-phase rotation, cosine, signed Q15
[59:44]   Common-phase rotation, sine, signed Q15
========= ================================================================

The block multiplies y by (cos + j sin) before equalization. A packet
sends symbol 0 tones 0 to N - 1, then symbol 1, and so on, where N is the
descriptor's tone count, with TLAST on the last tone of the last symbol.
The number of symbols is not declared in advance.

LLR output
~~~~~~~~~~

TDATA carries 12 signed 8-bit LLRs for each of the 4 streams: bit b of
stream k is at bit 96k + 8b. A positive LLR favours bit value 0. TUSER
carries:

========= ================================================================
Bits      Field
========= ================================================================
[3:0]     RU index of the tone
[7:4]     Stream mask (streams of the RU)
[11:8]    Reason code
[15:12]   Bits per symbol of the RU (1 to 12)
[19:16]   Packet tag
[31:20]   Symbol index
[43:32]   Tone index
========= ================================================================

TLAST is set exactly on the last tone of each packet. An erased tone has
all-zero LLRs. For a tone of a packet with a descriptor error, and for a
tone that no RU covers, the RU, stream-mask and bits fields are zero.
Lanes of streams outside the RU and lanes at and above the RU's bits per
symbol are zero.

SINR summary
~~~~~~~~~~~~

One beat is sent per RU per packet, in the order in which the RUs' last
tones pass in symbol 0. [3:0] is the packet tag, [7:4] the RU index,
[55:8] the mean SINR of streams 0 to 3 over the RU's tones of symbol 0 in
the 12-bit SINR format (stream k at bit 8 + 12k), and [63:56] is zero.
TLAST marks the RU whose last tone is highest. The exact mean is defined
in :doc:`arith_back`. The summary never holds up the LLR stream: a beat
that cannot be queued is dropped and counted. A packet with a descriptor
error sends no summary. If a packet ends before the last tone of some RU
in symbol 0, those RUs send no beat, and the packet's summary then has no
TLAST.

Numeric formats
---------------

=============== ===================================================================
Quantity        Format
=============== ===================================================================
H, y            Signed Q15 I and Q, value = integer / 2^15
Common phase    Signed Q15 cosine and sine
Noise variance  m * 2^(-8 - 2e), m 8-bit, e 4-bit, in the squared units of H.
                m = 0 is zero
SINR            12-bit float: e = [11:7], f = [6:0]; zero when e = 0, else
                (1 + f/128) * 2^(e - 11)
Gain field      Row shift = [15:12] and c code e = [11:7], f = [6:0]; the gain
                is 1 + c, with c = (1 + f/128) * 2^(e - 17); a stream is off
                when e = 0
Threshold uf16  e = [15:10], f = [9:0]; zero when e = 0, else
                (1 + f/1024) * 2^(e - 32)
LLR             Signed 8-bit, saturated to -128 .. 127, magnitude truncated
                toward zero
=============== ===================================================================

Block-floating values inside the block follow one rule: a W-bit mantissa
is a two's-complement fraction, and a set of mantissas is normalized when
every entry has bit W-1 equal to bit W-2 and at least one entry has bit
W-3 different from bit W-1. This is the rule ``1/4 <= max|entry| < 1/2`` of
the reference design, stated for two's complement. No arithmetic wraps.
Every adder, multiplier and shift saturates and reports to its unit's
saturation counter.

Demapping
---------

Each stream's symbol uses binary-reflected Gray PAM on each axis. With n
bits per symbol, the I axis carries ceil(n/2) bits and the Q axis
floor(n/2) bits, so n = 1 is BPSK on I and odd n gives a rectangular
constellation. On an axis with M = 2^m points, point i (i = 0 at the most
negative point) sits at a(2i - M + 1) and has label i XOR (i >> 1), MSB
first. The spacing a = sqrt(3 / (M_I^2 + M_Q^2 - 2)) gives the
constellation unit average energy (M_Q = 1 for BPSK). LLR lane b of a
stream holds the I-axis bits MSB first for b < ceil(n/2), then the Q-axis
bits MSB first.

The LLR of a bit is the max-log value

  ``L = rho * (min over points with bit 1 of |x - p|^2 - min over points with bit 0 of |x - p|^2)``

evaluated per axis on the unbiased symbol estimate x, where rho is the
stream's post-detection SINR on that tone. Before this, the axis value is
clipped to the outermost constellation points, so ``|L|`` never exceeds
rho * a^2 * M^2 on an axis with M points. Every tone limits rho times
LLR_SCALE / 256 to a ceiling set by its bits per symbol, from 256 (24.1 dB)
for BPSK to 65,536 (48.2 dB) for 4096-QAM. An ill-conditioned tone uses
rho * ILL_DERATE / 256 under a ceiling of at most 64 (18.1 dB). The
output is saturate(truncate(L * LLR_SCALE / 256)). The fixed-point
evaluation is defined in :doc:`arith_back`.

Reason codes
------------

Every output tone carries one reason code. When several apply, the lowest
erasure code wins. Codes 0 and 1 keep their LLRs, every other code erases
the tone.

==== =================== =============================================================
Code Name                Meaning
==== =================== =============================================================
0    OK                  LLRs present
1    Ill-conditioned     LLRs present, scaled with the derated SINR under a ceiling
2    Flush               Tone flushed by software
3    Descriptor error    The packet's descriptor was malformed
4    Data index error    The data beat's tone or symbol index was not the expected one
5    Estimate missing    No channel estimate for this tone (early TLAST, packet
                         closed by a later tag, or beyond the weight bank's watermark)
6    Estimate index      The estimate beat for this tone had a wrong index
7    No RU               No valid RU covers the tone
8    Channel changed     The detector found the channel changed during reuse
9    Inversion invalid   The Gram matrix could not be inverted within range
==== =================== =============================================================

Packets, tags and order
-----------------------

Every descriptor carries a 4-bit packet tag, and the estimate and data
streams carry it in TUSER. The three inputs are independent in-order
streams matched by tag. A descriptor's tag must differ from the tags of
all packets in flight, and a descriptor that repeats one is a descriptor
error (tag in use). The last paragraphs of this section give the cycle
in which a packet leaves flight.

A beat on the estimate or data stream is handled as follows:

* A beat with the tag of the packet open on that stream belongs to it.
* A beat with the tag of a later accepted packet closes the open packet
  and every packet between them on that stream. Their missing estimates
  give tones with reason 5 (estimate missing). An estimate beat closes
  them in the first cycle in which it is presented (TVALID high) with the
  later packet's tag, whether or not it is taken in that cycle, for
  example while it waits with TREADY low for its packet's free bank. A
  data beat closes the open data packet in the first cycle in which it is
  presented, unless that packet has taken a beat and the data FIFO is full
  in that cycle (a cycle counted in CNT_FIFO_STALLS). The close then comes
  in the first later cycle in which the FIFO has room. Each packet between
  them closes one cycle after the one before it, and the beat itself is
  taken at the earliest in the cycle after the last of these closes. A
  data packet closed this way ends with its last received tone, which then
  carries TLAST. Its data stream counts as closed from the cycle of its
  close, both for leaving flight and for a later beat with its tag.
* A beat with the tag of a packet whose descriptor is accepted in cycle H
  is handled by these rules from cycle H + 4. Presented in cycles H to
  H + 3, it waits with TREADY low, and cycle H + 4 then counts as the
  first cycle in which it is presented.
* A beat whose tag matches no accepted packet is held with TREADY low
  while a descriptor with the same tag waits on ``s_axis_desc``
  (presented and not yet accepted). The beat
  then closes the open packet and every accepted packet after it on that
  stream, as a beat of a later accepted packet does, so a held beat never
  stops the packets in flight from leaving. Every other beat whose tag
  matches no accepted packet is dropped and counted (CHEST_DROPPED or
  DATA_DROPPED), also while a descriptor of another tag waits.
* A beat with the tag of a packet whose stream has already ended (at its
  TLAST, at the data timeout or when a later tag closed it) is handled
  as a beat whose tag matches no accepted packet, unless a later accepted
  packet has that tag. It ends up dropped and counted in
  CNT_CHEST_DROPPED or CNT_DATA_DROPPED and sets FLAGS.BEAT_DROPPED. It
  is not a malformed case, so an estimate beat after TLAST is not
  counted as an estimate beat after the count. While a descriptor with
  the same tag waits, the beat is held as above and is then taken into
  the new packet, because the block cannot tell it from that packet's
  own beat. Reuse a tag only once the upstream has stopped sending beats
  of its earlier packet.

This also resynchronizes the streams after a reset with the upstream still
running. It follows that you must present a packet's descriptor on
``s_axis_desc`` no later than the packet's first estimate beat and its
first data beat: a beat that arrives while its descriptor is neither
accepted nor waiting is dropped. Because TLAST may be missing, the block holds the newest data
beat of a packet until the next beat or TLAST arrives, or until
DATA_TIMEOUT cycles pass. A packet closed by the timeout ends on its
newest beat, which then carries TLAST. The data of packet q can always be
delivered without the estimates of packet q + 2 being accepted, so an
upstream may hold estimates back until data drains.

Every data tone leaves exactly once, in order, either with LLRs or as an
erasure, and the packet's TLAST lands on its last tone. Packets never
merge. A data beat with the wrong tone or symbol index is erased with
reason 4 and leaves carrying the index that was expected. A data TLAST
before a symbol's last tone ends the packet there.

A packet is in flight from the cycle in which its descriptor is accepted
up to and including the cycle in which it leaves. It leaves in the latest
of these cycles:

* the first cycle in which its last LLR beat is presented on
  ``m_axis_llr``,
* the second cycle after its estimate stream ends, at its estimate TLAST
  or when a later tag closes it,
* the cycle after the one in which the packet accepted before it leaves.

A descriptor accepted in the cycle in which the packet leaves therefore
finds the tag in use, and one accepted in any later cycle does not. For a
packet with a valid descriptor and at least one data beat, the estimates
end before its first tone is equalized, so the tag is free from the cycle
after its last LLR beat is first presented, and always once that beat has
been accepted. A packet with a descriptor error can send its erased tones
before its estimates arrive, and it stays in flight until they end. A
packet whose data stream a later tag closes before any beat of its own
leaves no LLR beat. For it the first item is the cycle after its data
stream is closed. If its descriptor is valid, it also stays in flight
until its estimate job has run, which can end some cycles after the
second item and later still when the job waits for a free weight bank,
and a reuse packet stays in flight until its detector verdict is known.
No port shows either, so reuse such a tag only as the next paragraph
allows.

The block holds at most four packets and they leave in order, so the
packets in flight are always among the last four accepted. A tag that
none of the three descriptors before it carries is never in use. A
descriptor waits with TREADY low while four packets are in flight, and
also while the weights built by the estimate job of the packet accepted
four descriptors before it are still being written. The jobs that build
weights are those of compute-now packets and of window packet Nw in
short delay. A discarded build (see `Weight policy`_) counts until its
bank is no longer WRITING. The background build of a long-delay window
keeps its own copy of its source packet's settings, so it holds no
descriptor. No packet is in flight once ``STATUS.FLUSH_BUSY`` has
cleared after a flush, or once a soft reset has ended.

Weight policy
-------------

A packet is bound to a role and a weight bank when its first channel
estimate beat is accepted. The block has two weight banks. A bank is
FREE, WRITING, READY or LIVE. It is written only while WRITING and read
for equalization only while READY or LIVE. A packet's data tones are
admitted only when the bank they read is READY or LIVE and, for a reuse
packet, the detector's verdict is known.

Recompute (policy 0)
  Every packet is compute-now: its estimates run through preprocessing
  into a FREE bank at one tone per clock, and the packet's data use that
  bank once it is READY.

Short delay (policy 1)
  A clean compute-now bank opens a window of Nw further packets that
  reuse it. Window packet Nw also runs its own estimates into the free
  bank, which becomes live from the next packet, so weights are one
  packet old at first use.

Long delay (policy 2)
  Window packet 2 writes its normalized estimates into the free bank.
  Background preprocessing then reads them back at one tone per
  LD_INTERVAL cycles (Nw when zero, at least 2) and writes the weights in
  place, so the build is spread over the window with one source packet.
  The bank becomes live at the next window's first packet, which waits
  for it if the build is late (counted in LATE_BUILDS).

The estimates of every reuse packet go to the channel-change detector,
which compares them with the reference samples of the live bank. The
first estimate beat of a reuse packet is held until the previous packet's
verdict is known. The detector trips when the normalized correlation is
below CORR_THRESH, when the complex gain alpha leaves GAIN_WINDOW, when
any active chain's noise variance differs from the bank's, scaled by
``|alpha|^2``, by more than SNR_WINDOW, when the part of the packet's
channel that the correction cannot restore has more power than the noise
total, or when a gain fitted to one stream column over one quarter of the
sampled tones removes more than 1/32 of the noise total from that part.
The noise total is the smallest noise variance of the active chains,
counted once for each active chain and each sampled tone that carries an
estimate. Only the stream columns of each tone's RU are compared. With
every noise register zero the smallest variance is NOISE_FLOOR, whose
reset value lies far below the rounding of the estimates, so a gain or
phase step then trips on that rounding alone. On a trip, the packet's
tones are erased with reason 8, the bank takes no further packets and is
freed when the last packet using it drains, a long-delay build in progress
is discarded, and the next packet is compute-now. A packet that trips while it computes a
full bank of its own (window packet Nw in short delay) waits for that
bank and uses it, with correction one, instead of being erased.
A packet that did not trip is equalized with the stored weights and the
correction 1/alpha, and its LLRs and SINR summary use the stored SINR
derated for the gain, the noise and the residual that the detector
measures, about ``min(1, |alpha|^2 n_ref / n) / (1 + rho)`` over the
active chains, where rho is the residual power in units of the smallest
noise variance (:doc:`arith_track`, Derate). The residual includes the
errors of both estimates, so a reuse packet of an unchanged channel
reports a lower SINR than a compute-now packet of the same channel.

Window packet Nw in short delay and window packet 2 in long delay have two
roles at once: they reuse the live bank for their own data, so they get
their own verdict against it, and they fill the free bank for later
packets.

A packet with a descriptor error neither counts as a window packet nor
ends the window. A reuse packet falls back to compute-now, and its window
ends as on a trip, when no live bank matches its tone count, chain mask
and RU table select, when the live bank is stale or not clean, or when its policy or
Nw differs from the window's. For the next window's first packet the bank
built in the window takes the place of the live bank, and when that bank
does not match, the packet falls back at once, without waiting for a late
build or counting one, and a build still running is discarded. A bank
written from a packet with any estimate framing error is not clean and
serves only that packet. A policy-0 packet inside a window ends the window
in the same way, so the next packet of the window's policy computes its
own weights and opens a new window.

A weight build that no packet will read is discarded as soon as this is
known: no packet is bound to its bank, no window keeps the bank for its
next packets, and the packet that computes it has its verdict, which
passes. This is the case for the bank that window packet Nw in short delay
builds from estimates with a framing error once its verdict passes, and
for a build whose window ends before its bank is used. A compute-now
packet can claim a discarded bank while the build's last weights are
still on their way. The block drops those writes, so the bank holds only
the new packet's weights and becomes READY when they are complete. A bank
claimed in this way is not claimed again before a weight build has ended
in it, and until then a packet that finds no other bank waits for it to be
FREE. The descriptor accepted four after the packet of a discarded build
waits, as for any build, while that bank is WRITING, which includes the
build of a packet that claimed the bank in this way.

In long delay, a bank that window packet 2 stores from estimates with a
framing error gets no background build. It is released when the store
ends and none of its tones is inverted, so it adds nothing to
CNT_ILL_COND, CNT_INV_INVALID or CNT_SAT[1] to CNT_SAT[3]. When the
store's detector job is complete, the rest of the window keeps reusing the
live bank, and window packet Nw + 1 computes its own weights and opens a
new window without waiting and without a late build. An early TLAST before
the store's last sampled tone leaves its detector job incomplete, so the
packet trips and the window ends (:doc:`arith_track`). In short delay, window packet Nw computes its bank at one tone per
clock whether its estimates are clean or not, so its tones count as those
of any compute-now packet.

A bank is built under the RU table that its source packet (the packet
whose estimates it holds) copied when its descriptor was accepted. An
APB write to any entry of that table that completes in or after the
cycle of that acceptance makes the bank stale, whatever its strobes and
value. A stale bank stays stale until it is freed, so no number of later
writes can make it match again. Packets already bound to the bank keep
using it, because they copied the same table. Note that a write also
ends reuse for packets accepted before it, which then compute their own
weights.

For this rule a packet binds in the cycle in which ingest takes its
estimate job, which is 8 cycles before its first estimate beat is
accepted. A write that completes in cycle W ends reuse for every packet
that binds in cycle W + 1 or later. A packet that binds in cycle W or
earlier keeps the bank. In terms of the ports, a write to the table ends
the reuse of a packet whose first estimate beat is accepted in cycle A
when it completes in cycle A - 9 or earlier, and leaves that packet on
the bank when it completes in cycle A - 8 or later.

Ingest takes a job only in a cycle in which the packet's first estimate
beat is presented, so the rule holds however late that beat comes. The
packet binds in the first cycle in which both its job is ready and the
beat is presented, and the beat is accepted exactly 8 cycles later. A
write that completes before the first cycle in which the beat is
presented therefore always ends the packet's reuse. Data beats play no
part in the binding. A reuse packet whose estimate stream a later tag
closes before any beat of its own binds in the cycle in which that tag
closes it, which the ports do not show while the closing beat waits.
Its tones leave with reason 5 either way.

A write that ends a packet's reuse also delays its job. If the packet has
not bound by cycle W, in which the write completes, a reuse job of it
that is ready in cycle W + 1 is taken back in that cycle, and its
compute-now job is ready from cycle W + 4 at the earliest. It is ready in
exactly that cycle when the packet's reuse job was ready in cycle W + 1,
the bank that the live window does not use is FREE, and no long-delay
build is being discarded. So when the reuse job is ready before the
packet's first estimate beat is presented in cycle P and the bank
conditions hold, the beat is accepted in cycle P + 8 after a write in
cycle P - 4 or earlier, in cycle W + 12 after a write in cycle P - 3,
P - 2 or P - 1, and, with the live bank kept, in cycle P + 8 after a
write in cycle P or later.

Weight reads
------------

The equalizer reads one weight word for each data tone, at the tone's
index, from the bank that the tone's packet reads. A read of a bank that is
neither READY nor LIVE, or at or past the bank's watermark, returns an
all-zero word, erases the tone with reason 5 and counts in
CNT_BANK_READ_INVALID. The tone is equalized with the word it reads, and a
saturation on its way counts in CNT_SAT[5] even when the tone is erased.

The tones below are erased before equalization and read no weight word:

* every tone of a packet with a descriptor error (reason 3),
* a data beat with the wrong tone or symbol index (reason 4),
* a tone beyond the last estimate that its packet delivered, when the
  packet's estimates ended early by TLAST or by a later tag (reason 5).

The equalizer takes an all-zero weight word, all-zero samples and a zero
common-phase rotation for such a tone. The tone therefore never counts in
CNT_SAT[5] or in CNT_BANK_READ_INVALID. A tone that its packet's
estimates cover but whose read falls past the bank's watermark is not in
this list. It is read and counted as above.

A flush overrides these rules. A tone that leaves with reason 2 reads its
packet's bank, which the flush may already have released, so whether it
counts in either counter depends on timing.

Malformed input
---------------

Every case below is flagged in FLAGS and counted in its MALFORMED counter.
A descriptor counts one case, of the lowest type that applies. An
estimate packet counts each of types 5 to 9 at most once, when its
estimate stream ends. A data packet counts type 10 once for every beat
with a wrong index, and types 11 to 13 once, when its data stream ends.
After any malformed packet, processing resumes within 64 cycles of the
next start-of-packet. For this target a packet starts in the first cycle
in which its descriptor and its first estimate beat are both presented,
and processing resumes when that beat is taken. The block meets this
only when the packet can start at once, that is when fewer than four
packets are in flight, a bank is free or held by a build that no packet
will read, and, for a reuse packet, the previous verdict is known. The
cases that miss it are listed in :doc:`known_issues`.

=================================== =========================================================
Case                                Outcome
=================================== =========================================================
Tone count 0, above MAX_TONES or    Descriptor error: the estimates are consumed and dropped,
above WBUF_TONES                    every data tone leaves erased with reason 3
Chain mask zero within NUM_CHAINS   Descriptor error, as above
Policy 3                            Descriptor error, as above
Tag of a packet in flight           Descriptor error, as above
RU table invalid (streams above     Descriptor error, as above
active chains or NUM_STREAMS,
range past the tone count, two
valid entries overlapping)
Estimate tone index out of order    That tone is erased with reason 6 in a packet that
                                    computes or stores a bank, and the bank is not clean. A
                                    reuse packet's tones keep their outcome
Estimate tone index past the count  As above
Estimate TLAST early                Tones after it are erased with reason 5
Estimate beats after the count      Dropped up to TLAST or the next tag
Estimate TLAST missing              Packet closed by the next tag, missing tones reason 5
Data tone or symbol index wrong     That tone is erased with reason 4
Data TLAST early                    Packet ends at that beat
Data TLAST missing                  Packet closed by the next tag or the timeout
=================================== =========================================================

A packet with a descriptor error counts no data framing case, and each of
its tones carries the tone and symbol index of its own beat. Its data
stream still ends at TLAST, a later tag or the timeout.

Flush and resets
----------------

Flush
  A flush closes every open packet by itself, without any further beat
  on the inputs. Call the cycle in which the APB write of 1 to
  CTRL.FLUSH completes cycle W. The flush takes every packet whose
  descriptor is accepted up to and including cycle W + 1. From cycle
  W + 2 until the flush is complete, ``s_axis_desc_tready`` is low, and
  a further write to CTRL.FLUSH has no effect.

  The data beats of a flushed packet taken on ``s_axis_data`` up to
  cycle W + 1 are its last. Each of them leaves ``m_axis_llr`` exactly
  once and in order, and the last of them carries TLAST. A flushed
  packet with no data beat taken leaves no tone. Tones admitted to the
  equalizer up to cycle W + 1 keep their own outcome, and every later
  tone of a flushed packet leaves as an erasure with reason 2. On
  ``m_axis_llr`` the flushed tones are therefore a run with their own
  reason codes followed by a run with reason 2, and either run may be
  empty. The SINR summary counts a flushed tone as an erasure.

  No estimate beat is taken into a flushed packet from cycle W + 2. The
  weight banks that the flushed packets wrote or read are released, and
  a long-delay build in progress is discarded. Weights of a discarded
  build (see `Weight policy`_) that are still on their way are dropped,
  so they never reach a bank that a packet accepted after the flush
  claims.

  A beat on ``s_axis_chest`` or ``s_axis_data`` that carries the tag of
  a flushed packet and is presented from cycle W + 2 on is never taken
  into that packet. It may wait with TREADY low while the flush closes
  the packets ahead of it, and it is then handled as a beat of an
  unknown tag (see `Packets, tags and order`_). It is dropped and
  counted in CNT_CHEST_DROPPED or CNT_DATA_DROPPED, unless a packet
  accepted after the flush or a descriptor waiting on ``s_axis_desc``
  has the same tag, in which case the beat goes to the new packet. Give
  the packets after a flush other tags until the upstream has stopped
  sending the flushed ones.

  The flush is complete when every tone of the flushed packets has been
  accepted on ``m_axis_llr`` or is the beat presented there, no estimate
  job or background build of a flushed packet is in flight, and both
  weight banks are FREE. The last flushed tone can therefore still wait
  for TREADY when the flush completes. In the next cycle
  STATUS.FLUSH_BUSY clears and descriptor intake resumes, and one cycle
  later FLAGS.FLUSH_DONE is set. Registers, counters, flags and
  CTRL.ENABLE are left as they were.

  The first packet after the flush is processed normally. Its first
  estimate beat is taken within 64 cycles of the later of two cycles:
  the cycle in which STATUS.FLUSH_BUSY clears, and the first cycle in
  which its descriptor and that beat are both presented.

Soft reset
  Writing CTRL.SOFT_RESET clears the datapath for 4 cycles: contexts,
  FIFOs, bank states and the detector. It also empties the preprocessing
  pipeline, so no weight of a build that started before it, discarded or
  not, is written after it. Registers, counters and flags are kept, and
  APB accesses proceed normally during a soft reset. Every input
  TREADY is low while the soft reset is active. An output beat already
  presented with TVALID is held until it is accepted. If that beat did
  not carry TLAST, one closing beat of the same packet follows, with zero
  LLRs, reason 2 and TLAST, so the sink never sees two packets merge.
  The same holds for the SINR summary stream.

Reset
  ``rst_ni`` clears everything, registers included. While it is low and
  until the synchronizer releases it, every TREADY and every TVALID is
  low. An output packet cut by ``rst_ni`` is not closed: you must reset
  the sink with the block.

  ``rst_ni`` overrides a soft reset, a flush and an APB access under way.
  A soft reset or flush that it meets does not resume after the reset, and
  ``FLAGS.FLUSH_DONE`` is not set for it.

  No APB transfer completes while the block is in reset. From the moment
  ``rst_ni`` falls until the synchronizer releases the block, PREADY and
  PSLVERR are low and PRDATA is 0, so an access under way or started in
  that time waits. An access that is still presented when the block leaves
  reset proceeds as if its first access cycle were the first cycle out of
  reset, also when it started before ``rst_ni`` fell. A write completes in
  that cycle and takes effect. A read completes one cycle later and
  returns the register's reset value. An access that you drop during the
  reset has no effect.

A beat presented in the first cycle after either reset ends is handled by
the rules of `Packets, tags and order`_, as in any later cycle. After
``rst_ni``, ``CTRL.ENABLE`` is clear, so a descriptor presented then waits
with TREADY low until you set it. Estimate and data beats with its tag
wait with it, and beats of any other tag are taken, dropped and counted,
because no packet is open.

Simultaneous requests
---------------------

=================================================== ===============================================
Requests that meet                                  Outcome
=================================================== ===============================================
APB write to an RU table or threshold in the cycle  The packet snapshots the old value; the write
a descriptor is accepted                            applies from the next descriptor, and a bank
                                                    built from the packet under that table is stale
APB write to an RU table in the cycle a reuse       The packet keeps the live bank; a write that
packet binds                                        completes one cycle earlier ends its reuse
Counter event in the cycle of an APB write to the   The counter takes the written value plus the
counter                                             event. The event is lost and sets
                                                    ``COUNTER_SATURATED`` only when the written
                                                    value, merged by byte lane, is 0xFFFFFFFF
Counter event in the cycle of an APB read           The read returns the value before the event
Sticky flag event in the cycle of its W1C           The flag stays set
Descriptor handshake in cycle W + 1 of a flush      The descriptor is accepted and flushed
Soft reset during an APB access                     The access completes normally
Soft reset and flush together                       The soft reset wins; the flush completes at once
                                                    and sets ``FLUSH_DONE``
``rst_ni`` during a soft reset or a flush           The reset wins, as given under Reset
``rst_ni`` during an APB access                     The access waits with PREADY low and completes
                                                    after the reset, as given under Reset
APB write that clears ``CTRL.ENABLE`` in the cycle  The descriptor is accepted. Intake stops from
of a descriptor handshake                           the next cycle, and every packet in flight runs
                                                    to its end as before
APB write to DATA_TIMEOUT while a packet's data     The packet keeps the timeout it copied when its
stream is open                                      descriptor was accepted. The write applies from
                                                    the next descriptor
Two descriptors for the same tag, the first in      The second is a descriptor error (tag in use)
flight
Descriptor with the tag of a packet in the cycle    Descriptor error (tag in use). In the next
in which that packet leaves                         cycle the tag is free
Descriptor handshake in the cycle in which a        The descriptor counts in CNT_PACKETS, and the
CTRL.SOFT_RESET write completes, or one cycle       soft reset discards it before validation, so
earlier                                             it counts no malformed case. A handshake two or
                                                    more cycles earlier is validated and counted
                                                    as usual, and its packet is cleared
CTRL write that sets ENABLE and FLUSH together,     A descriptor waiting in cycle W + 1 is accepted
completing in cycle W                               and flushed. Intake stops from cycle W + 2
                                                    until the flush is complete
CTRL.FLUSH write completing in cycle W while a      The flush completes at once and sets
soft reset is active in cycle W + 1                 ``FLUSH_DONE``, as for soft reset and flush
                                                    together
Estimate or data beat with the tag of a packet      The beat waits with TREADY low and is handled
whose descriptor is accepted in cycle H,            as a beat of that packet from cycle H + 4
presented in cycles H to H + 3
Data beat with a later tag in the cycle in which    The later tag closes the packet, which counts
the timeout would close the open data packet        as TLAST missing and not as a timeout
Flush write completing in cycle W and the close of  A close in cycle W + 1 or earlier counts as
a data packet by a later tag or the timeout         usual. From cycle W + 2 the flush closes the
                                                    packet, which then counts no data framing case
Flush write completing in cycle W and an estimate   A packet whose estimate stream has not ended by
packet with a framing error                         cycle W + 1 counts no estimate framing case
APB write to a threshold or LD_INTERVAL during a    The build uses the values that window packet 2
long-delay background build                         copied when its descriptor was accepted
=================================================== ===============================================

Accuracy and throughput targets
-------------------------------

The targets are the requirements' figures. Each is measured by the make
target named in the README results table.

* Preprocessing: with no backpressure, all weights and SINRs of a
  4,096-tone 8 x 4 packet are written within 4,500 cycles of the first
  estimate beat, measured from the first accepted estimate beat to the
  write of the packet's last weight word.
* Equalization and demapping sustain one tone per clock with a sink that
  is always ready.
* Accuracy on 20,000 seeded i.i.d. Rayleigh 8 x 4 channels at SNR 0 to 40
  dB, with singular values respread to condition numbers 10, 30, 100,
  1,000 and 10,000. Up to condition number 100, the equalized-symbol error
  energy relative to a float64 MMSE on the same quantized inputs, taken
  over all tones of the bin, is at most -40 dB, and every stream's SINR is
  within 0.5 dB of the float value. Above condition number 100 and up to
  10,000, every tone is flagged (reason 1 or an erasure). In every bin,
  every LLR satisfies ``|L_hw| <= 10^(1/20) |L_float| + 1 LSB``, where
  L_float is the float model's max-log LLR in output units passed through
  the same saturation.
* Recovery: every malformed case above is flagged and counted, and
  processing resumes within 64 cycles of the next start of packet.
