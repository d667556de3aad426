Acquisition registers
=====================

The acquisition block sits at block 3 of the register map. Configuration words 0 to 2 belong to
commit group 2 and are written to the shadow copy, then committed. The unit takes a commit on the
edge that ends a search (the edge that raises acq_done), or on the next clock when no search is
running, the unit is disabled, or the new CTRL word clears EN. A commit taken at the end of a
search already decides whether another search follows, so clearing CONT or RETRY there stops the
searches at once. Status words are read live, and the result fields change on the edge that
raises acq_done.

The reset configuration is all zero except THRESH, which resets to 12.0. It leaves the unit
disabled and quiet.

Operation
---------

A search starts on an acq_start pulse from the carrier loop while EN is set, or by itself while
CONT is set. The first sample taken after the start begins a new block, so a search never uses
samples from before its start. An acq_start during a search restarts it from an empty block. Each
search ends with one acq_done pulse. When the peak passes the threshold, acq_found is high with it,
acq_freq holds the peak bin times 2^23 and evt_done is raised. Otherwise acq_found is low and
evt_fail is raised. After a failure the unit starts again at once when RETRY is set, and after any
result when CONT is set. acq_freq holds its value until the next result.

Clearing EN stops a search at once, without acq_done. acq_start is ignored while EN is clear.

The acq_valid strobes must be at least 32 clocks apart. At 500 ksps they are 128 clocks apart.

Configuration words
-------------------

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 66

   * - word
     - name
     - bits
     - meaning
   * - 0
     - CTRL
     - 0
     - EN. Enables the unit. Clearing it stops a search and returns to idle.
   * -
     -
     - 1
     - CONT. Search continuously, without acq_start.
   * -
     -
     - 2
     - RETRY. Start a new search after a failed one.
   * - 1
     - BLOCKS
     - 3:0
     - Blocks accumulated per search, minus one (0 is 1 block, 15 is 16 blocks).
   * - 2
     - THRESH
     - 15:0
     - Detection threshold T as a multiple of the noise floor, unsigned with 8 fraction bits.
       A peak P is found when P x 820 x 256 > T x NOISE. Reset value 0x0C00 (12.0).

Other bits are reserved and read back as written.

Status words
------------

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 66

   * - word
     - name
     - bits
     - meaning
   * - 0
     - STATE
     - 1:0
     - Search state: 0 idle, 1 collecting and transforming blocks, 2 deciding.
   * -
     -
     - 2
     - FFT engine busy.
   * -
     -
     - 3
     - FOUND. Result of the last search.
   * -
     -
     - 4
     - DONE. At least one search has ended since reset.
   * -
     -
     - 12:8
     - Blocks transformed and accumulated in the current or last search (0 to 16).
   * -
     -
     - 31:16
     - Wrapping count of completed searches.
   * - 1
     - PEAK_BIN
     - 31:0
     - Peak bin of the last search, signed (-410 to 410). The bin spacing is 488.28125 Hz.
   * - 2
     - PEAK_POWER
     - 31:0
     - Accumulated power of the peak bin (see the numerics section for the scale).
   * - 3, 4
     - NOISE_LO, NOISE_HI
     - 31:0, 9:0
     - Noise total, the sum of the 820 bins of -412 to 412 outside peak +/- 2, unsigned 42 bits.
       The noise floor is NOISE / 820.

Every status word reads zero after a core reset.
