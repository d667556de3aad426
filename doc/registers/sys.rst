System registers
================

Block 0 holds the registers that belong to the block as a whole. They live in the register-file
reset domain, so ``presetn`` returns them to the values below and ``rst_n`` alone leaves them
alone. Words 0x020 to 0x0FC of block 0 are reserved.

.. list-table::
   :header-rows: 1
   :widths: 10 14 10 12 54

   * - address
     - name
     - access
     - reset
     - use
   * - 0x000
     - ID
     - RO
     - see below
     - Magic number, version and build.
   * - 0x004
     - COMMIT
     - RW
     - 0
     - Write 1 to bit g to request a commit of group g. Reads the pending bits.
   * - 0x008
     - FLAGS
     - RW1C
     - 0
     - Sticky event flags. Writing 1 to a bit clears it.
   * - 0x00C
     - IRQ_EN
     - RW
     - 0
     - Interrupt enable, one bit per flag.
   * - 0x010
     - IRQ_STATUS
     - RO
     - 0
     - FLAGS AND IRQ_EN.
   * - 0x014
     - SCRATCH
     - RW
     - 0
     - 32 bits for software, no effect on the hardware.
   * - 0x018
     - STATUS
     - RO
     - 0
     - Bit 0 (CORE_RESET) is high while the core domain is in reset.
   * - 0x01C
     - CHAN_RESET
     - RW
     - 0
     - One bit per uplink channel. A bit at 1 holds that channel's receiver in reset.

ID
~~

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - bits
     - field
     - value
   * - 31:16
     - MAGIC
     - 0x5242
   * - 15:8
     - VERSION
     - 0x11, release 1.1 (major number in bits 15:12, minor in 11:8)
   * - 7:6
     -
     - 0
   * - 5:4
     - CHANNELS
     - number of uplink channels, 1 or 2 (the ``CHANNELS`` parameter)
   * - 3:2
     -
     - 0
   * - 1:0
     - BUILD
     - 0 regenerative, 1 transparent, 2 command receiver

In the regenerative build with one uplink channel, ID therefore reads 0x52421110, and with two
channels 0x52421120. Release 1.0 had no CHANNELS field and read 0x52421000.

COMMIT
~~~~~~

Bit g of COMMIT belongs to commit group g, whose unit block is block g + 1.

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - bit
     - group
     - unit
   * - 0
     - DDC
     - rbx_ddc
   * - 1
     - AGC
     - rbx_agc
   * - 2
     - ACQ
     - rbx_acq
   * - 3
     - CPLL
     - rbx_cpll
   * - 4
     - XNCO
     - rbx_xnco
   * - 5
     - TCD
     - rbx_tcd
   * - 6
     - RACQ
     - rbx_racq
   * - 7
     - RDLL
     - rbx_rdll
   * - 8
     - RGEN
     - rbx_rgen
   * - 9
     - DLMOD
     - rbx_dlmod
   * - 10
     - MEAS
     - rbx_meas
   * - 11
     - REF
     - reference selection (block 0xC), with ``CHANNELS = 2`` only

Writing 0 to a bit has no effect, so a pending commit cannot be withdrawn by software. Bits of
groups whose unit is absent from the build, bit 11 with ``CHANNELS = 1``, and bits 31:12 are
ignored on writes and read as 0. A write to COMMIT while the core domain is in reset is refused
with PSLVERR and sets nothing.

FLAGS and IRQ_EN
~~~~~~~~~~~~~~~~

FLAGS, IRQ_EN and IRQ_STATUS use the same bit positions. Bits 31:23 read as 0 and ignore writes,
and so does bit 22 with ``CHANNELS = 1``. A flag of a unit that is absent from the build never
sets.

.. list-table::
   :header-rows: 1
   :widths: 10 26 64

   * - bit
     - flag
     - set by
   * - 0
     - AGC_FULLSCALE
     - rbx_agc: ADC samples at full scale reached the fast-attack count
   * - 1
     - AGC_SAT
     - rbx_agc: a loop accumulator or the gain word reached its limit
   * - 2
     - ACQ_DONE
     - rbx_acq: a peak was found and handed to the carrier PLL
   * - 3
     - ACQ_FAIL
     - rbx_acq: no peak above the threshold after the set number of blocks
   * - 4
     - CPLL_LOCK
     - rbx_cpll: carrier lock declared
   * - 5
     - CPLL_LOSS
     - rbx_cpll: carrier lock lost
   * - 6
     - CPLL_TIMEOUT
     - rbx_cpll: lock timeout
   * - 7
     - CPLL_FALSE_LOCK
     - rbx_cpll: sideband false lock detected
   * - 8
     - CPLL_SAT
     - rbx_cpll: a loop accumulator reached its limit
   * - 9
     - DDC_SAT
     - rbx_ddc: an output sample saturated
   * - 10
     - TCD_LOCK
     - rbx_tcd: bit lock declared
   * - 11
     - TCD_LOSS
     - rbx_tcd: bit lock lost
   * - 12
     - TCD_FIFO_OVF
     - rbx_tcd: a soft bit found the FIFO full and was dropped
   * - 13
     - TCD_SAT
     - rbx_tcd: a loop accumulator reached its limit
   * - 14
     - RACQ_DONE
     - rbx_racq: code acquisition succeeded
   * - 15
     - RACQ_FAIL
     - rbx_racq: code acquisition failed
   * - 16
     - RDLL_LOCK
     - rbx_rdll: code lock declared
   * - 17
     - RDLL_LOSS
     - rbx_rdll: code lock lost
   * - 18
     - RDLL_SAT
     - rbx_rdll: a loop accumulator reached its limit
   * - 19
     - MEAS_LATCH
     - rbx_meas: a snapshot was taken
   * - 20
     - MEAS_OVERRUN
     - rbx_meas: a snapshot replaced one whose SEQ word had not been read
   * - 21
     - RACQ_SAT
     - rbx_racq: a fold bin saturated
   * - 22
     - REF_CHANGE
     - reference selection: the active reference changed (``CHANNELS = 2`` only)

CHAN_RESET
~~~~~~~~~~

Bit 0 belongs to channel 0 and bit 1 to channel 1. Writing 1 to a bit holds that channel's receiver
units in reset from the second clock after the write, and writing 0 releases them. The register file, the
other channel and the downlink keep running. The output ``chan_reset`` of the register file is a
flop that changes on the edge that ends the write. ``presetn`` clears both bits, while ``rst_n``
leaves them as they are. With ``CHANNELS = 1`` bit 1 reads 0 and ignores writes. Section Channel
reset gives what a held channel does.

Channel 1's block 0
~~~~~~~~~~~~~~~~~~~

With ``CHANNELS = 2`` channel 1 has its own COMMIT, FLAGS, IRQ_EN and IRQ_STATUS at the addresses
of channel 0's plus 0x1000. They use channel 0's bit positions, so the same driver serves either
channel through a base address. Every other word of block 0 on channel 1's page is reserved, ID,
SCRATCH, STATUS and CHAN_RESET included. With ``CHANNELS = 1`` every address with ``paddr[12]``
set is refused.

.. list-table::
   :header-rows: 1
   :widths: 10 14 10 12 54

   * - address
     - name
     - access
     - reset
     - use
   * - 0x1004
     - COMMIT
     - RW
     - 0
     - Bits 0 (DDC), 1 (AGC), 2 (ACQ), 3 (CPLL) and 5 (TCD) request and show commits of channel
       1's groups. Other bits read 0 and ignore writes.
   * - 0x1008
     - FLAGS
     - RW1C
     - 0
     - Channel 1's receiver flags, bits 0 to 13 as in channel 0's FLAGS. Bits 31:14 read 0.
   * - 0x100C
     - IRQ_EN
     - RW
     - 0
     - Interrupt enable of channel 1's flags, bits 13:0.
   * - 0x1010
     - IRQ_STATUS
     - RO
     - 0
     - FLAGS AND IRQ_EN of channel 1.

Channel 1's COMMIT follows the rules of channel 0's. It is refused while the core domain is in
reset, and a COMMIT with bit 3 set is refused when the K1 pair of channel 1's own carrier shadow is
out of range, whatever channel 0's pair holds. ``irq`` is high while either channel's IRQ_STATUS is
not zero. For example, software enables channel 1's carrier lock interrupt by writing 0x10 to
0x100C and clears the flag by writing 0x10 to 0x1008.

The reference policy and its status words are in block 0xC, tabled in section Reference registers.
