3.10 tg_out
===========

tg_out turns measurement records, soft symbols and events into one AXI4-Stream of records. Each
source fills a staging buffer of flops with whole records. A round-robin arbiter takes one complete
record at a time, gives it the next sequence number and either copies it into the output FIFO or,
when the whole record does not fit, drops it and counts it. The FIFO is one 2048 x 64 single-port
SRAM behind tg_ram_sp. Record formats, drop rules and the timing at the pins are given in the
interface document (section 6).

3.10.1 Structure
----------------

The unit is built from the modules in the following table.

===============  ==============================================================================
Module           Contents
===============  ==============================================================================
tg_out           Source, arbiter and FIFO instances, status packing
tg_out_meas      Measurement staging buffer, 128 words
tg_out_sym       Eight soft-symbol packers and a queue of eight complete records
tg_out_event     Event queue of 16 entries with timestamps
tg_out_arb       Round-robin choice, fit check, sequence number, overflow counter, word emission
tg_out_fifo      Row packing, SRAM port schedule, read-side framing, output buffer, AXI4-Stream
tg_out_pkg       Sizes, source numbering and the header builder
===============  ==============================================================================

3.10.2 Sources
--------------

All three sources present the same interface to the arbiter: a valid flag, the length of the
head record in words (sequence word included), the word at an index given by the arbiter (index 0
is the header), and a pop strobe. Each source also reports the records it dropped in the cycle.

**Measurement staging.** meas_rec_i delivers whole records, header first, at most one word per
cycle, with gaps allowed between words but no interleaving of records. The header LENGTH must equal
the number of words delivered plus one and must lie between 2 and 32. The buffer is a circular
array of 128 words. When a header arrives, the record is accepted only if LENGTH - 1 words are
free, otherwise the whole record is dropped and counted. A counter of complete records raises the
valid flag, so the arbiter never starts on a record still arriving. A pop advances the read pointer
by LENGTH - 1.

The length of the head record is registered from the word at the next read pointer. The shortest
record (LENGTH 2) is a header alone, which is complete in the cycle it is stored, so a header
written at the next read pointer is taken into the length register from the input in that cycle.
The valid flag, raised one cycle later, then always comes with the head record's length, and the
length is held until the pop.

**Soft-symbol packers.** Each channel and branch ({chan, q_branch}, eight in all) has a packer
holding up to 31 symbols and the time_i of its first symbol. The 32nd symbol completes the record,
which is pushed into the record queue in the same cycle with that symbol in place, and the packer
restarts at zero. Each packer also counts its completed records modulo 2^15, and the count before
a record goes into that record's header. The queue holds eight complete records of 338 bits (packer
number, timestamp, record count and 256 bits of symbols). A completed record that finds the queue
full is dropped and counted, and still advances the record count. Clearing SYMBOL_EN resets every
packer count and record count.

**Event queue.** Up to three events arrive per cycle. They are written in source order at
consecutive entries, each with time_i of that cycle, as long as entries are free, and the rest are
dropped and counted. An entry holds source, channel, code, argument and timestamp (88 bits).

3.10.3 Arbiter
--------------

When idle, the arbiter looks at the sources in round-robin order, starting after the source it
served last. In one cycle it takes the first valid record, computes rows = ceil(LENGTH/2), and
compares rows with the FIFO's free space. If the record fits, rows are reserved and the arbiter
becomes busy. Otherwise the record is popped and dropped in that same cycle. Both outcomes consume
a sequence number. A busy arbiter emits one word per cycle while the FIFO accepts: the source
header, then the sequence number latched when the record was taken, then the source words from
index 1. The last word pops the source and returns the arbiter to idle, so records are separated by
one idle cycle.

The sequence counter advances each cycle by the number of records taken (0 or 1) plus the records
dropped at the staging buffers (0 to 5). The overflow counter advances by the FIFO drops plus the
staging drops. Both wrap at 2^32. overflow_o is a registered flag that is high in the cycle after
any drop, and it feeds IRQ_STATUS.OVERFLOW.

3.10.4 FIFO and Port Schedule
-----------------------------

The FIFO stores 64-bit rows. A record always starts in the low half of a row. Words are paired into
rows as they arrive from the arbiter, and a record of odd length ends in a row whose high half is
unused. The reader recovers the framing from the headers, so no flag bits are stored. Three
pointers of 12 bits count rows: reserve (advanced by the arbiter's reservation), write and read.
Free space is 2048 - (reserve - read). The level reported as fifo_words is reserve - read.

Complete rows wait in a two-entry row buffer. The single SRAM port is scheduled as follows:

1. In every other cycle (the write slot), a waiting row is written. This matches the arbiter's rate
   of one word per cycle.
2. In every cycle not used by a write, a read is issued if a written row is waiting and the output
   buffer has room for two more words beyond those already in flight.

The row buffer is full only when two short odd records end within three cycles, and then the
arbiter waits a cycle. Read data returns RamReadLat = 2 cycles after the request. The reader keeps
the number of words left in the current record. When that number is zero the low word of a row is
a header, and its LENGTH sets the count. Each row yields one or two words with their last flag into
an output buffer of eight words. The AXI4-Stream register is loaded from the buffer whenever it is
empty or its beat is accepted. With TREADY high the output moves one word every cycle, even for
odd records, because reads can use every cycle that no write takes.

3.10.5 Latency
--------------

With the FIFO empty, the arbiter idle and TREADY high, TVALID of a record's first beat rises 9 or
10 cycles after the cycle in which the record's last input is presented (last measurement word,
32nd symbol or the event). The cycle depends on the phase of the write slot. The path is: staging
(1 cycle), arbiter decision (1), header and sequence word into a row (2), write slot (1 or 2),
read (1), SRAM and its output register (2) and output buffer to AXI4-Stream register (1).

3.10.6 Capacity
---------------

The FIFO is sized from the largest record rate of the specification. The figures are given in the
following table.

=====================================================  ==================
Quantity                                               Value
=====================================================  ==================
Soft values, 4 channels QPSK at 256 ksym/s, I and Q    2.048 M/s
Soft-symbol records (32 values, 12 words, 6 rows)      64,000 /s
Rows for soft symbols                                  384,000 /s
Measurement records, 4 per epoch, 100 epochs/s         400 /s
Rows for measurement records (32 words, 16 rows)       6,400 /s
Total rows                                             390,400 /s
Stored bit rate (64 bits per row)                      24.99 Mbit/s
Rows filled in 5 ms                                    1,952
FIFO rows                                              2,048
Time to fill the FIFO at this rate                     5.25 ms
=====================================================  ==================

The payload is 16.4 Mbit/s of soft symbols and 0.4 Mbit/s of measurements. The 64-bit timestamp
and the sequence number add a third to the soft-symbol records. Events are rare and are left out
of the sum. The staging buffers add a further margin of up to 128 measurement words, eight
soft-symbol records and 16 events.

3.10.7 Staging Limits
---------------------

In normal operation no staging buffer drops a record, for the reasons below. A drop there is still
counted exactly, so sequence numbers stay consistent whatever the sources do.

1. The arbiter never waits for the sink. It drops a record that does not fit in one cycle, so every
   staging buffer drains at least at the arbiter's rate even while the sink is stalled.
2. Measurement records of one epoch arrive at no more than one word per cycle and total at most
   4 x 31 = 124 words, which the 128-word buffer holds even if the arbiter serves nothing else.
3. Each packer completes at most one record per 32 of its symbols, and the queue has one entry per
   packer, so it fills only if a packer completes twice before the queue is served once.
4. A burst of up to 16 events is held while the arbiter copies a whole measurement epoch.

3.10.8 Assertions
-----------------

The unit carries concurrent assertions on the FIFO (written rows never exceed the depth, reserved
rows never exceed the depth, no read of an empty FIFO, a reservation fits the free space), on the
buffers (measurement staging, symbol queue, event queue, row buffer and output buffer within their
depths, and the staged head length equal to the header at the read pointer), on the stream (TVALID, TDATA and TLAST held while TVALID is high and TREADY low, TVALID
known, TVALID low in reset), on order (every record leaves with a sequence number above the one
before, modulo 2^32, and the number written with each admitted record equals the previous record's
number plus one plus the drops that the overflow counter counted between their admissions) and on
the inputs (measurement header length from 2 to 32, the last word at the header's length).

3.10.9 Verification Notes
-------------------------

Before the top-level tests existed, the unit was simulated alone with a testbench that is not kept
in the repository. It drove the unit with a model of the record formats written from the interface
document and a sink with random stalls. Each received record was matched against the
expected records of its source, in order. The runs are listed in the following table. All passed
with random initial state.

===========  ==========================================================================  ===============
Case         Stimulus                                                                    Result
===========  ==========================================================================  ===============
basic        All sources, sink ready 40%, enables toggled, 8 seeds                       No drop, exact
stall5ms     4 channels QPSK at 256 ksym/s, one 32-word epoch, 466,667-cycle stall       No drop, 1932 rows
overflow     As above with an 800,000-cycle stall                                        208 dropped, counted
events       Three events per cycle, sink stalled for 3000 cycles                        8493 dropped, counted
throughput   Sink released with the FIFO full                                            2000 beats in 2000 cycles
reset        Reset in mid-traffic, traffic again from sequence 0                         No drop, exact
latency      Single record into an idle unit                                             9 and 10 cycles
===========  ==========================================================================  ===============

The unit has its own testbench (``make run-test T=<test>``). It matches every received record
word for word against the records offered by each source, in order, checks that the sequence gaps
equal the drops counted by the overflow counter and holds the stream to its handshake rules. Its
tests are listed in the following table.

==============  ==================================================================================
Test            Stimulus
==============  ==================================================================================
out_events      Three events per cycle against the event queue, then stalls past the FIFO depth
out_symbols     Symbol completions bunched against busy measurement and event sources
out_meas        Measurement staging full, every record length from 3 to 32
out_meas_short  Measurement records of 2 words back to back, then every length from 2 to 32
out_reset       Reset in mid-traffic, traffic from the first cycle after it
==============  ==================================================================================
