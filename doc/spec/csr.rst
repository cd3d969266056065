3.9 tg_csr
==========

tg_csr is the APB4 slave of the block. It holds the global configuration, a shadow and an active
configuration set per channel, the interrupt registers and the read-back of every status input. The
register map, the bus timing and the commit rules seen at the pins are given in the interface
document (sections 3 to 5) and are not repeated here.

3.9.1 Structure
---------------

The unit is built from the modules in the following table.

==================  ===========================================================================
Module              Contents
==================  ===========================================================================
tg_csr              Address decode, access errors, global registers, response registers
tg_csr_chan         One channel: shadow set, active set, commit-pending flag (four instances)
tg_csr_status       Status read-back and the shared holding register for upper words
tg_csr_irq          Event-to-interrupt map, IRQ_STATUS, IRQ_ENABLE and irq_o
tg_csr_pkg          Register offsets, reset values and the field maps of both set layouts
==================  ===========================================================================

The field maps are functions in tg_csr_pkg. set_read forms the 32-bit word at a set offset from a
chan_cfg_t, and set_write returns the chan_cfg_t with the fields of one word replaced. The same
functions serve the shadow and the active set, so the two layouts cannot drift apart, and the
C header and the interface tables are written from the same field list.

3.9.2 Access Pipeline
---------------------

The first cycle of the access phase is decoded from the live PADDR, PWRITE, PWDATA and PSTRB. In that
cycle the unit computes the read word, the error flag and, for a write, the merged word
(old & ~mask) | (PWDATA & mask), where mask expands PSTRB to bytes. At the end of the cycle the write
is applied and PRDATA, PSLVERR and PREADY are registered. The path from PADDR to the response
registers is one decode and a 32-bit read multiplexer of about 500 words (8 sets of 53 words, the
global blocks and 40 channel status words), about ten multiplexer levels, well inside the 10.714 ns period.
PREADY, PSLVERR and PRDATA leave the unit from flops, so the pins see no combinational path through
the unit.

Command bits (COMMIT, IRQ_STATUS) are not merged with the old value. They are the written data ANDed
with the strobe mask, so a byte with a low strobe never repeats a command.

3.9.3 Commit
------------

Each tg_csr_chan holds shadow_q, active_q and pending_q. A commit sets pending_q. While pending_q
is high, shadow writes and further commits of that channel are refused at the decoder, so shadow_q
is frozen and serves as the snapshot. No third copy of the set is kept. The set is applied when

   apply = pending_q and (tick_i or not active_q.enable)

and at the end of that cycle active_q takes shadow_q as a whole and pending_q clears. cfg_o is
active_q, so every field changes on one clock edge. A channel whose active enable is 0 is in soft
reset, and its commit is applied on the cycle after the write. Such a channel keeps its loop tick,
but its state holds nothing that the tick must protect, so the commit need not wait for it.

cfg_o[c] changes at the edge that ends the tick cycle of channel c. A unit that processes the tick
over several cycles must register the fields it needs in the tick cycle, so that it never mixes
old and new fields within one update.

3.9.4 Interrupts
----------------

tg_csr_irq decodes the three event inputs every cycle and ORs the resulting bits with overflow_i.
The next status is (status and not clear) or set, so a new event wins over a W1C clear in the same
cycle. irq_o is a flop loaded with the OR of next status and next enable, which makes irq_o equal
to the OR of the status and enable registers in every cycle.

3.9.5 Storage
-------------

The following table gives the flops of the unit.

===================================  =========  ====================================================
Item                                 Flops      Note
===================================  =========  ====================================================
Shadow sets                          4 x 1383   Every field of chan_cfg_t
Active sets                          4 x 1383   Drive cfg_o
Global configuration                 180        Every field of global_cfg_t
EPOCH_STEP_LO holding register       32
Upper-word holding register          32
Interrupt status, enable, irq_o      17
Pending flags                        4
Response (PREADY, PSLVERR, PRDATA)   34
===================================  =========  ====================================================

The two sets together take 11,064 flops. The active set is the configuration the units use,
and the shadow set is what software writes while the units run, so neither can be folded into
the other.

3.9.6 Assertions
----------------

The unit carries concurrent assertions for the bus (one wait state, PSLVERR only with PREADY,
PENABLE only with PSEL, address and direction stable through the access phase, the master holding
PSEL and PENABLE until PREADY), for the decoder (at most one block selected) and for the commit
(no shadow write or commit while pending, shadow frozen while pending, the active set changing only
on apply and then to the shadow value). irq_o is asserted equal to the OR of the enabled status
bits in every cycle.

3.9.7 Verification Notes
------------------------

Before the top-level tests existed, the unit was simulated alone with a testbench that is not kept
in the repository. It drove the unit through APB from the interface tables: reset values of every
register, 200 random writes with random strobes to the global registers, 150 per channel to the
shadow sets, the error list, commits of disabled and enabled channels with the tick schedule of one
tick per channel every 1024 cycles, commits whose access cycle is the tick cycle (applied 1024
cycles later) and the cycle before it (applied one cycle later), refused writes and commits while
pending, the EPOCH_STEP pairing, the interrupt map, set-wins-clear, the status registers and the
holding register, and a reset during an access. It passed with random initial state on three seeds.
No regression test of the unit exists yet.
