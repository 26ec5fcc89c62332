.. =============================================================================
.. interface.rst
.. Nisida-DPD ports, SPI and register map
.. =============================================================================

##################################
Nisida-DPD Interface Specification
##################################

1. Description
==============

Nisida-DPD is seen from outside through three groups of pins: the paired ADC
inputs with tx_en and load_strobe, the coefficient DAC outputs with the
coupler switch select and the skew code, and a mode-0 SPI slave with one
interrupt line. Every setting and every result is a 16-bit register word
behind the SPI slave, and both builds share one register map. Where a field
belongs to a unit, its arithmetic is given in that unit's specification, and
the map here gives its position, width, reset value and unit.

2. Ports
========

Table 1 lists the ports of both builds. E is the number of elements (1 in
Nisida-DPD-1, 4 in Nisida-DPD-4). nsd_dpd1 has no obs_sel port. Every input
except rst_n and the SPI pins is sampled at the rising edge of clk, and every
output is driven by a flop clocked by clk. The column In reset gives what the
block drives or does while the internal reset of section 3 is asserted.

.. list-table:: Table 1. Ports
   :header-rows: 1
   :widths: 17 6 9 11 57

   * - Port
     - Dir
     - Width
     - In reset
     - Description
   * - clk
     - in
     - 1
     - running
     - 80 MHz clock, one pair slot per cycle
   * - rst_n
     - in
     - 1
     - low
     - Asynchronous reset, active low
   * - adc_valid
     - in
     - 1
     - ignored
     - Both ADC words are valid in this cycle
   * - ref_i, ref_q
     - in
     - 10 each
     - ignored
     - Reference ADC (x), two's complement, full scale 512 counts
   * - obs_i, obs_q
     - in
     - 10 each
     - ignored
     - Observation ADC (y), two's complement, full scale 512 counts
   * - tx_en
     - in
     - 1
     - ignored
     - Transmit enable from the baseband
   * - load_strobe
     - in
     - 1
     - ignored
     - Commanded DAC load boundary, one-cycle pulse
   * - dac_i, dac_q
     - out
     - E x 8 each
     - 128
     - Coefficient DAC codes, offset binary, element e in bits 8e+7 to 8e
   * - dac_load
     - out
     - E
     - 0
     - One-cycle pulse in the first cycle in which element e shows new codes
   * - obs_sel
     - out
     - 2
     - 0
     - Coupler switch select (Nisida-DPD-4 only)
   * - obs_skew
     - out
     - 6
     - 32
     - Observation ADC sampling-skew code of the observed element
   * - spi_sclk
     - in
     - 1
     - ignored
     - SPI clock, asynchronous to clk, idle low
   * - spi_cs_n
     - in
     - 1
     - ignored
     - SPI chip select, asynchronous, active low
   * - spi_mosi
     - in
     - 1
     - ignored
     - SPI data from the host, asynchronous
   * - spi_miso
     - out
     - 1
     - 0
     - SPI data to the host
   * - spi_miso_oe
     - out
     - 1
     - 0
     - Output enable of the spi_miso pad, active high
   * - irq
     - out
     - 1
     - 0
     - Level interrupt, active high

Table 2 gives the delays of the synchronous ports relative to the rising
edge of clk at the pins, as the SDC states them. The SPI pins are timed by
section 4.

.. list-table:: Table 2. Synchronous port delays
   :header-rows: 1
   :widths: 50 25 25

   * - Ports
     - Min (ns)
     - Max (ns)
   * - Input delay of adc_valid, ref_i, ref_q, obs_i, obs_q, tx_en,
       load_strobe
     - 1.0
     - 5.0
   * - Output delay of dac_i, dac_q, dac_load, obs_sel, obs_skew, irq
     - -0.5
     - 4.0

3. Clock and Reset
==================

The block has one clock, clk, and one reset domain. rst_n asserts
asynchronously and is released through nsd_reset_sync, so the internal reset
ends at the second rising edge of clk after rst_n rises. While the internal
reset is asserted the block ignores adc_valid, tx_en, load_strobe and the SPI
pins, drives dac_load, irq, spi_miso and spi_miso_oe low, holds dac_i and
dac_q at 128, obs_sel at 0, obs_skew at 32 (the reset value of SKEW_START)
and every register at its reset value.

Every synchronous input is accepted from the first rising edge of clk after
the internal reset ends. A pair presented with adc_valid in that cycle is
seen by the front end. Reset enters HOLD, and because CTRL.FREEZE resets to 0
the engine returns to RUN once tx_en is high, as after any TX-off gap
(Sequencer Specification, section 3.1). Windows then open once the guards
have run, whether or not an element is enabled. Their verdicts and solves are
counted in section 6.13, take part in the starvation test of IRQ_STATUS.STARVE
and are captured as telemetry, so the statistics, histogram, ρ² and residual
fraction of a channel can be read before any element adapts. The controller
takes no result of a disabled element. The event counters, the last verdict
and the telemetry therefore keep their reset values after reset only while
tx_en stays low or CTRL.FREEZE is set.

The SPI slave waits for CS_n high before it accepts a frame, so a frame that
was in progress when reset asserted is ignored to its end. A frame is
accepted when spi_cs_n is high at the first rising edge of clk after the
internal reset ends (the third edge after rst_n rises) and falls after that
edge. A reset during a frame ends the frame at once. A data word not yet
complete is discarded, and words already written were reset with the rest of
the register file.

4. SPI Slave
============

4.1 Frame
---------

The slave uses SPI mode 0 (CPOL = 0, CPHA = 0). The host drives spi_mosi
after the falling edge of spi_sclk, and each side samples on the rising edge.
Bits are sent MSB first. A frame runs from the falling edge of spi_cs_n to
its rising edge and consists of a 16-bit header followed by any number of
16-bit data words. Table 3 gives the header.

.. list-table:: Table 3. Frame header
   :header-rows: 1
   :widths: 15 15 70

   * - Bit
     - Name
     - Description
   * - 15
     - R
     - 1 for a read frame, 0 for a write frame
   * - 14:1
     - ADDR
     - Word address of the first data word
   * - 0
     - T
     - Turnaround bit, ignored. It gives the read path one SCLK period.

The first data word goes to or comes from ADDR, and each further word to the
next address. The address wraps from 0x3FFF to 0x0000. A frame is either a
read or a write throughout.

In a write frame the slave samples spi_mosi and drives spi_miso low. A data
word is written when its sixteenth bit arrives. A word cut short by the rise
of spi_cs_n is discarded, and the words before it stay written.

In a read frame spi_mosi is ignored after the header. The slave drives bit
15 of the first data word on spi_miso after the rising edge of SCLK that
carries T, and each further bit after the rising edge that carried the bit
before it, so the host samples data bit k of a word on the rising edge that
follows. spi_miso is low during the header. Each word is fetched from the
register file one SCLK period before its first bit is driven, after the
fifteenth rising edge of the slot before it.

spi_miso_oe is high while a frame is in progress and low otherwise. It rises
two clk cycles after spi_cs_n is first sampled low and falls two clk cycles
after spi_cs_n is first sampled high, so a board with more than one slave
on spi_miso sees no overlap as long as the host keeps spi_cs_n of all slaves
high for at least 50 ns between frames.

4.2 Sampling
------------

spi_sclk, spi_cs_n and spi_mosi pass through two-flop synchronizers (nsd_sync)
and the slave detects the SCLK edges in clk. Let E be the rising edge of clk
that first samples a rising edge of spi_sclk high. The slave then:

* takes spi_mosi as sampled by the clk edge before E, which lies at most
  12.5 ns before the SCLK edge at the pin,
* updates spi_miso at edge E + 2,
* completes a data word at edge E + 2 when the SCLK edge was its sixteenth,
  and the written register holds the new value and drives the units from
  edge E + 3.

E lies at most 12.5 ns after the SCLK edge at the pin plus the input pad and
synchronizer setup, so spi_miso is valid at most 3 clk periods (37.5 ns) plus
those delays and the clock-to-output time after the SCLK edge. An SCLK edge
that arrives within the setup window of a clk edge can be resolved low there
and seen at the next edge, which still lies within that bound. The input
bound of section 4.3 keeps the MOSI and SCLK paths within 0.5 ns of each
other, well inside the 2.5 ns by which the MOSI setup of Table 4 exceeds the
12.5 ns of the first item.

4.3 Timing
----------

Table 4 gives the timing that the host must meet at the pins of the block.

.. list-table:: Table 4. SPI timing at the block pins
   :header-rows: 1
   :widths: 55 15 15 15

   * - Parameter
     - Min
     - Max
     - Unit
   * - SCLK frequency
     -
     - 20
     - MHz
   * - SCLK period
     - 50
     -
     - ns
   * - SCLK high time, SCLK low time
     - 20
     -
     - ns
   * - MOSI setup to SCLK rising edge
     - 15
     -
     - ns
   * - MOSI hold after SCLK rising edge
     - 5
     -
     - ns
   * - CS_n falling edge to first SCLK rising edge
     - 25
     -
     - ns
   * - Last SCLK rising edge to CS_n rising edge
     - 25
     -
     - ns
   * - CS_n high time between frames
     - 50
     -
     - ns
   * - SCLK rising edge to MISO valid (at the block pin)
     -
     - 44.5
     - ns
   * - SCLK rising edge to MISO change (hold at the block pin)
     - 25
     -
     - ns

At 20 MHz the SCLK period is 4 clk periods. The slave updates spi_miso at
most 37.5 ns after the SCLK edge plus the on-chip delays, so 12.5 ns remain
until the next rising edge at the host. Table 5 splits that time. The MISO
valid time of Table 4 is 37.5 ns plus its on-chip items (input pad,
synchronizer setup, clock-to-output and output pad, 7.0 ns). The SDC holds
the clock-to-output item by constraining clk to spi_miso and spi_miso_oe to
3.0 ns. It gives spi_sclk, spi_cs_n and spi_mosi the input pad item as their
input delay (0.0 ns to 1.5 ns) and bounds the path from each of them to its
first synchronizer flop at 0.0 ns to 2.0 ns, the input pad and synchronizer
items together. This bound replaces a clocked check. It includes the setup
time of the flop but neither clock latency nor clock uncertainty. Synthesis
times the upper bound and layout times both, and the layout's report check
fails when one is missed.

.. list-table:: Table 5. Split of the 12.5 ns MISO margin at 20 MHz
   :header-rows: 1
   :widths: 70 30

   * - Item
     - Budget (ns)
   * - SCLK board delay, host to block
     - 1.0
   * - Input pad of spi_sclk
     - 1.5
   * - Synchronizer setup and clock uncertainty
     - 0.5
   * - Clock insertion and clock-to-output of the MISO flop
     - 3.0
   * - Output pad of spi_miso
     - 2.0
   * - MISO board delay, block to host
     - 1.0
   * - Host setup time
     - 3.5
   * - Total
     - 12.5

A host with a longer setup time or a longer board must lower SCLK. Each
nanosecond beyond the budget of Table 5 adds 4 ns to the shortest SCLK
period, because the MISO update keeps its cycle count.

5. Register Access
==================

5.1 Access types
----------------

Registers are 16-bit words at 14-bit word addresses. Table 6 lists the access
types used in the map.

.. list-table:: Table 6. Access types
   :header-rows: 1
   :widths: 12 88

   * - Type
     - Behaviour
   * - RW
     - Read and write. Bits outside the fields read 0 and ignore writes.
   * - RO
     - Read only. Writes are ignored.
   * - RL
     - Read and write while locked fields allow it (section 5.3).
   * - W1C
     - Read. Writing 1 to a bit clears it, writing 0 leaves it.
   * - WO
     - Write only, self-clearing command bits. Reads return 0.

Every address that the map does not list reads 0 and ignores writes, and so
does every register of an element that the build does not have (element 1
and above in Nisida-DPD-1). Reads have no side effect other than the high
word latch of section 5.2.

Signed fields are two's complement and are sign-extended to the full width of
their register. Unsigned fields are zero-extended.

5.2 Two-word registers
----------------------

A register wider than 16 bits takes two words. Its low word sits at the even
address given in the map and holds bits 15:0, and the next address holds the
high word. Both are read and written atomically:

* Reading the low word fetches both words in the same clk cycle and keeps the
  high word for the latch. A read of the high word returns the latched copy
  if the last low word shifted out belonged to the same register, and the
  live value otherwise. The latch is taken at the first SCLK rising edge of
  the low word's slot, when the host clocks its first bit, so a word that is
  fetched but never shifted out because spi_cs_n rose does not move it.
* Writing the low word stages it and changes nothing. Writing the high word
  commits both halves in one cycle, with the staged low word if the last low
  word written belonged to the same register, and with the current low half
  otherwise.

Both rules hold across frames. A burst that reads or writes the low word and
then the high word, in one frame or in two, sees or sets one consistent
value. There is one latch and one stage for the whole map, so another
two-word register read or written in between replaces them.

5.3 Locked registers
--------------------

The code bounds, the step limit and δ (CODE_MIN_I to DELTA_LOG2) are locked
while any bit of CTRL.ENABLE is set. The start codes of element e
(START_I(e), START_Q(e)) are locked while CTRL.ENABLE bit e is set. A write to
a locked register is dropped and sets ERROR.LOCKED_WRITE. The lock uses the
value of CTRL in the cycle of the write, so a frame that first clears
CTRL.ENABLE and then writes a bound is accepted.

6. Register Map
===============

6.1 Groups
----------

The map is grouped by unit, with room in every group. Table 7 lists the
groups.

.. list-table:: Table 7. Register groups
   :header-rows: 1
   :widths: 25 75

   * - Addresses
     - Group
   * - 0x0000-0x00FF
     - Identification, global control and interrupt
   * - 0x0100-0x01FF
     - Front end configuration
   * - 0x0200-0x02FF
     - Qualifier configuration
   * - 0x0300-0x03FF
     - Solver configuration
   * - 0x0400-0x04FF
     - Coefficient controller configuration
   * - 0x0500-0x05FF
     - Sequencer configuration
   * - 0x0600-0x06FF
     - Skew search configuration
   * - 0x1000-0x10FF
     - Engine status
   * - 0x1100-0x11FF
     - Element status, 0x40 words per element
   * - 0x2000-0x20FF
     - Last verdict and qualifier statistics
   * - 0x2100-0x217F
     - Histogram copy
   * - 0x2200-0x22FF
     - Per-result telemetry
   * - 0x3000-0x30FF
     - Event counters

Reset values are chosen so that one write of CTRL.ENABLE starts element 0
with 1,024-pair windows at mid-scale codes.

6.2 Identification, global control and interrupt
------------------------------------------------

Table 8 lists the registers of the first group.

.. list-table:: Table 8. Identification, global control and interrupt
   :header-rows: 1
   :widths: 10 18 8 12 52

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - ID
     - RO
     - 0x4E53
     - Block identifier
   * - 0x0001
     - VERSION
     - RO
     - 0x0101
     - Register map version, major in bits 15:8, minor in bits 7:0
   * - 0x0002
     - BUILD
     - RO
     - build
     - Build parameters (Table 9)
   * - 0x0003
     - SCRATCH
     - RW
     - 0x0000
     - 16 bits with no effect, for bus tests
   * - 0x0010
     - CTRL
     - RW
     - 0x0000
     - Engine control (Table 9)
   * - 0x0011
     - LOAD_GUARD
     - RW
     - 16
     - Bits 7:0. A DAC load is granted after tx_en has been low for this
       many cycles.
   * - 0x0012
     - COMMAND
     - WO
     - 0x0000
     - Commands (Table 9)
   * - 0x0013
     - ERROR
     - W1C
     - 0x0000
     - Sticky access errors (Table 9)
   * - 0x0020
     - IRQ_STATUS
     - W1C
     - 0x0000
     - Interrupt status, set by events (Table 10)
   * - 0x0021
     - IRQ_ENABLE
     - RW
     - 0x0000
     - Interrupt enable, same bit positions as IRQ_STATUS
   * - 0x0022
     - STARVE_LIMIT
     - RW
     - 256
     - Window outcomes without a solved window that raise
       IRQ_STATUS.STARVE. 0 turns the test off.

Table 9 gives the fields of the packed control registers.

.. list-table:: Table 9. Fields of BUILD, CTRL, COMMAND and ERROR
   :header-rows: 1
   :widths: 14 10 22 54

   * - Register
     - Bits
     - Field
     - Description
   * - BUILD
     - 2:0
     - ELEMENTS
     - Number of elements, 1 or 4
   * - BUILD
     - 12:8
     - LOG2N_LOW
     - Shortest window exponent of the build (10, or 4 in the reduced
       build)
   * - CTRL
     - 3:0
     - ENABLE
     - Enable of element e in bit e. Bits of elements the build does not
       have read 0.
   * - CTRL
     - 4
     - FREEZE
     - Stop adaptation and hold (section 7)
   * - CTRL
     - 5
     - BOUNDARY_LOAD
     - Also grant DAC loads on load_strobe
   * - CTRL
     - 6
     - TLM_HOLD
     - Freeze the telemetry snapshot, the last verdict and statistics, and
       the histogram copy
   * - COMMAND
     - 0
     - CNT_CLEAR
     - Writing 1 clears every event counter of section 6.13 and TLM_MISSED
       at the clk edge after the write takes effect
   * - COMMAND
     - 7:4
     - SKEW_SEARCH
     - Writing 1 to bit 4 + e starts a skew search of element e at the clk
       edge after the write takes effect (Skew Search Specification)
   * - ERROR
     - 0
     - LOCKED_WRITE
     - A write to a locked register was dropped (section 5.3)

Table 10 gives the interrupt bits. A bit of IRQ_STATUS is set in the cycle of
its event, for any element, and stays set until the host writes 1 to it. irq
is the OR over the bits of IRQ_STATUS AND IRQ_ENABLE, registered, so it
rises one cycle after the status bit and falls one cycle after the clearing
write takes effect.

.. list-table:: Table 10. Interrupt bits of IRQ_STATUS and IRQ_ENABLE
   :header-rows: 1
   :widths: 10 18 72

   * - Bit
     - Name
     - Event
   * - 0
     - ROLLBACK
     - Watchdog trip with rollback to the last-good codes
   * - 1
     - IDENT_DONE
     - Identification done, K written and the centre code loaded
   * - 2
     - IDENT_FAIL
     - Identification failed, the Jacobian was rejected
   * - 3
     - CONVERGE
     - An element met the TRACK entry condition
   * - 4
     - ALARM
     - A controller alarm event
   * - 5
     - STARVE
     - STARVE_LIMIT consecutive window outcomes passed without a solved
       window (section 6.13)

6.3 Front end configuration
---------------------------

Table 11 lists the front end registers. Their use is given in the Front End
Specification. Window-shaping fields are sampled when a window opens.

.. list-table:: Table 11. Front end configuration
   :header-rows: 1
   :widths: 10 18 8 8 10 46

   * - Address
     - Name
     - Access
     - Bits
     - Reset
     - Description
   * - 0x0100
     - DC_EN
     - RW
     - 0
     - 1
     - DC removal on
   * - 0x0101
     - DC_SHIFT
     - RW
     - 4:0
     - 12
     - DC estimate time constant 2^-k, k from 8 to 16 (other values act as
       the nearer limit)
   * - 0x0102
     - RAIL_MARGIN
     - RW
     - 5:0
     - 2
     - Rail-hit margin from full scale, in counts
   * - 0x0103
     - TX_DELAY
     - RW
     - 5:0
     - 0
     - Delay of tx_en and settle events to the ADC pairs, in cycles
   * - 0x0104
     - GUARD_ON
     - RW
     - 7:0
     - 16
     - Slots after the delayed tx_en rises before a pair is in service
   * - 0x0105
     - GUARD_OFF
     - RW
     - 7:0
     - 16
     - Tail guard after a window closes, in slots
   * - 0x0106
     - SETTLE_CYCLES
     - RW
     - 9:0
     - 64
     - Settle blank after a switch, skew change or DAC load, in cycles
   * - 0x0107
     - WIN_LOG2
     - RW
     - 4:0
     - 10
     - Window exponent L, N = 2^L. Values below BUILD.LOG2N_LOW act as it,
       values above 16 act as 16.

6.4 Qualifier configuration
---------------------------

Table 12 lists the qualifier registers. Their tests are given in the
Qualifier Specification. All are sampled when a window opens.

.. list-table:: Table 12. Qualifier configuration
   :header-rows: 1
   :widths: 10 14 8 8 10 50

   * - Address
     - Name
     - Access
     - Bits
     - Reset
     - Description
   * - 0x0200
     - PAPR_MIN
     - RW
     - 7:0
     - 0x10
     - Least peak-to-average ratio, unsigned with 3 fraction bits (2.0)
   * - 0x0201
     - PAPR_MAX
     - RW
     - 7:0
     - 0x80
     - Largest peak-to-average ratio, unsigned with 3 fraction bits (16.0)
   * - 0x0202
     - CLIP_FRAC
     - RW
     - 15:0
     - 0x0100
     - Largest clipped fraction of N, in units of 2^-16
   * - 0x0203
     - HIST_SHIFT
     - RW
     - 4:0
     - 11
     - Histogram bin min(63, \|x\|^2 >> HIST_SHIFT)
   * - 0x0204
     - OCC_BIN
     - RW
     - 5:0
     - 1
     - Lowest histogram bin counted as occupied
   * - 0x0205
     - GAIN_TOL
     - RW
     - 7:0
     - 32
     - Gain-step tolerance, in units of 1/64 octave of power ratio
       (about 1.5 dB)
   * - 0x0206
     - BLOCK_TOL
     - RW
     - 7:0
     - 8
     - Short-block gain-step tolerance, in units of 1/64 octave of power
       ratio (Qualifier Specification)
   * - 0x0207
     - GAP_RUN
     - RW
     - 9:0
     - 16
     - Shortest refused run of pairs below the gap floor, 0 turns the
       test off (Qualifier Specification)
   * - 0x0208
     - DC_LIMIT
     - RW
     - 15:0
     - 512
     - DC limit of the rail sums, in counts times the square root of the
       pair count, 0 turns the test off (Qualifier Specification)
   * - 0x0209
     - CREST_MIN
     - RW
     - 7:0
     - 16
     - Least segment peak-to-mean ratio, unsigned with 3 fraction bits,
       0 turns the test off (Qualifier Specification)
   * - 0x020A
     - LEVEL_TOL
     - RW
     - 7:0
     - 80
     - Block level tolerance, in units of 1/64 octave of power, 0 turns
       the test off (Qualifier Specification)
   * - 0x0210
     - PWR_MIN
     - RW
     - 19:0
     - 256
     - Least mean \|x\|^2, in counts squared (two words)
   * - 0x0212
     - PWR_MAX
     - RW
     - 19:0
     - 0x20000
     - Largest mean \|x\|^2, in counts squared (two words)
   * - 0x0214
     - OCC_MIN
     - RW
     - 16:0
     - 16
     - Least number of occupied pairs (two words)
   * - 0x0216
     - GAP_FLOOR
     - RW
     - 19:0
     - 64
     - Least segment mean \|x\|^2, in counts squared (two words)

6.5 Solver configuration
------------------------

Table 13 lists the solver registers. DET_TAU, RESID_MAX and JAC_TAU are
unsigned fractions in units of 2^-16. Their tests are given in the Solver
Specification.

.. list-table:: Table 13. Solver configuration
   :header-rows: 1
   :widths: 10 14 8 8 10 50

   * - Address
     - Name
     - Access
     - Bits
     - Reset
     - Description
   * - 0x0300
     - DET_TAU
     - RW
     - 15:0
     - 0x0400
     - Determinant-ratio limit τ, a window with det(G) < τ·A·C is
       ill-conditioned (1/64)
   * - 0x0301
     - RESID_MAX
     - RW
     - 15:0
     - 0x0080
     - Poor-fit limit λ on the residual fraction (about -27 dB)
   * - 0x0302
     - JAC_TAU
     - RW
     - 15:0
     - 0x1000
     - Jacobian limit, \|det(J)\| below this fraction of the squared
       Frobenius norm is rejected (1/16)
   * - 0x0303
     - RESID_REF_LOG2
     - RW
     - 2:0
     - 3
     - Exponent r of the poor-fit reference, which is seeded from 2^r
       solved windows and filtered with weight 2^-r
   * - 0x0304
     - RESID_REF_GAIN_LOG2
     - RW
     - 2:0
     - 2
     - A window is a poor fit above 2^λr times the reference, or above
       RESID_MAX, whichever is lower
   * - 0x0305
     - POOR_FIT_RESEED
     - RW
     - 7:0
     - 16
     - Consecutive poor fits of one element that reseed its reference, 0
       never reseeds

6.6 Coefficient controller configuration
----------------------------------------

Table 14 lists the controller registers. Codes are 8-bit offset binary.
Thresholds on codes are in units of 2^-12 code. The metric is the
controller's \|r3\|^2 format, floor((r3_re^2 + r3_im^2) / 2^12) with r3 in
units of 2^-20, saturated to 32 bits. Their use is given in the Controller
Specification.

.. list-table:: Table 14. Coefficient controller configuration
   :header-rows: 1
   :widths: 10 18 8 8 10 46

   * - Address
     - Name
     - Access
     - Bits
     - Reset
     - Description
   * - 0x0400
     - CODE_MIN_I
     - RL
     - 7:0
     - 0
     - Lower bound of the I code
   * - 0x0401
     - CODE_MAX_I
     - RL
     - 7:0
     - 255
     - Upper bound of the I code
   * - 0x0402
     - CODE_MIN_Q
     - RL
     - 7:0
     - 0
     - Lower bound of the Q code
   * - 0x0403
     - CODE_MAX_Q
     - RL
     - 7:0
     - 255
     - Upper bound of the Q code
   * - 0x0404
     - STEP_MAX
     - RL
     - 3:0
     - 15
     - Largest code step of one update, in codes
   * - 0x0405
     - DELTA_LOG2
     - RL
     - 2:0
     - 3
     - Identification perturbation δ = 2^d codes, d from 0 to 4 (δ = 8).
       Values above 4 act as 4 in the identification, while the enable check
       uses 2^d as written.
   * - 0x0406
     - IDENT_AVG_LOG2
     - RW
     - 2:0
     - 3
     - M = 2^m windows averaged at each identification point
   * - 0x0407
     - MU_ADAPT_LOG2
     - RW
     - 2:0
     - 0
     - Starting ADAPT step μ = 2^-m, m from 0 to 6
   * - 0x0408
     - MU_TRACK_LOG2
     - RW
     - 2:0
     - 6
     - TRACK step μ = 2^-m, m from 0 to 6
   * - 0x0409
     - MU_HALVE_UPDATES
     - RW
     - 7:0
     - 4
     - Accepted updates between halvings of the ADAPT step, 0 stops the
       halving
   * - 0x040A
     - TRACK_HYST
     - RW
     - 10:0
     - 0x400
     - TRACK hysteresis h, in 2^-12 code (0.25 code)
   * - 0x040B
     - GOOD_THRESH
     - RW
     - 15:0
     - 0x0900
     - Good threshold on the filtered error \|f\|, in 2^-12 code
       (0.5625 code)
   * - 0x040C
     - TRACK_COUNT
     - RW
     - 7:0
     - 4
     - Consecutive good updates that enter TRACK
   * - 0x040D
     - SAVE_COUNT
     - RW
     - 7:0
     - 8
     - Consecutive good updates in TRACK that save the last-good codes
   * - 0x040E
     - IDENT_HOLDOFF
     - RW
     - 7:0
     - 16
     - Window results before an identification retry after a rejected
       Jacobian
   * - 0x040F
     - WD_GAIN_LOG2
     - RW
     - 3:0
     - 2
     - Watchdog growth factor 2^g on the reference metric
   * - 0x0410
     - WD_COUNT
     - RW
     - 7:0
     - 3
     - Consecutive accepted results above the threshold that trip the
       watchdog
   * - 0x0411
     - ADAPT_LIMIT
     - RW
     - 7:0
     - 255
     - Accepted updates in ADAPT without TRACK entry that trip the watchdog
   * - 0x0412
     - TRIP_LIMIT
     - RW
     - 3:0
     - 3
     - Watchdog trips without a save between them that park the element, 0
       turns parking off
   * - 0x0413
     - CONV_FILT_LOG2
     - RW
     - 2:0
     - 6
     - Exponent k of the filtered error that judges convergence, weight
       2^-k at N = 1,024 (Controller Specification)
   * - 0x0414
     - WD_FLOOR_F
     - RW
     - 15:0
     - 0x2000
     - Floor of the watchdog growth test on the filtered error, unsigned,
       2^-12 code (Controller Specification)
   * - 0x0420
     - WD_FLOOR
     - RW
     - 31:0
     - 0x40000
     - Watchdog floor metric (two words)
   * - 0x0480 + 0x10·e
     - START_I(e)
     - RL
     - 7:0
     - 128
     - Start code of the I axis of element e
   * - 0x0481 + 0x10·e
     - START_Q(e)
     - RL
     - 7:0
     - 128
     - Start code of the Q axis of element e

6.7 Sequencer and skew search configuration
-------------------------------------------

Table 15 lists the sequencer and skew search registers. CTRL and LOAD_GUARD
of section 6.2 also belong to the sequencer. Their use is given in the
Sequencer Specification.

.. list-table:: Table 15. Sequencer and skew search configuration
   :header-rows: 1
   :widths: 10 18 8 8 10 46

   * - Address
     - Name
     - Access
     - Bits
     - Reset
     - Description
   * - 0x0500
     - DWELL_RESULTS
     - RW
     - 7:0
     - 8
     - Accepted results per dwell on one element (Nisida-DPD-4)
   * - 0x0501
     - DWELL_WINDOWS
     - RW
     - 7:0
     - 32
     - Closed or aborted windows that end a dwell early (Nisida-DPD-4)
   * - 0x0600
     - SKEW_EN
     - RW
     - 0
     - 0
     - An enabled element starts with the skew search
   * - 0x0601
     - SKEW_AVG_LOG2
     - RW
     - 2:0
     - 2
     - ρ² is averaged over 2^a results at each code
   * - 0x0602
     - SKEW_MARGIN
     - RW
     - 15:0
     - 0x0010
     - Margin by which a neighbour must beat the current code, ρ² in
       units of 2^-16
   * - 0x0603
     - SKEW_BUDGET
     - RW
     - 5:0
     - 16
     - Largest number of skew steps of one search
   * - 0x0610 + e
     - SKEW_START(e)
     - RW
     - 5:0
     - 32
     - Start skew code of element e

6.8 Engine status
-----------------

Table 16 lists the engine status registers. They show the live value of
the unit that drives them.

.. list-table:: Table 16. Engine status
   :header-rows: 1
   :widths: 10 18 8 8 56

   * - Address
     - Name
     - Access
     - Bits
     - Description
   * - 0x1000
     - RUN_STATUS
     - RO
     - 9:0
     - Run state and observed element (Table 17)
   * - 0x1001
     - NEXT_SEQ
     - RO
     - 7:0
     - Sequence number of the next window to open
   * - 0x1002
     - OBS_SKEW
     - RO
     - 5:0
     - Skew code on obs_skew
   * - 0x1003
     - ENABLE_REFUSED
     - RO
     - 3:0
     - Bit e is set while the sequencer reports a refused enable of
       element e
   * - 0x1004
     - DC_EST_REF_I
     - RO
     - 9:0
     - DC estimate of ref_i, signed counts
   * - 0x1005
     - DC_EST_REF_Q
     - RO
     - 9:0
     - DC estimate of ref_q, signed counts
   * - 0x1006
     - DC_EST_OBS_I
     - RO
     - 9:0
     - DC estimate of obs_i, signed counts
   * - 0x1007
     - DC_EST_OBS_Q
     - RO
     - 9:0
     - DC estimate of obs_q, signed counts

Table 17 gives the fields of RUN_STATUS.

.. list-table:: Table 17. Fields of RUN_STATUS
   :header-rows: 1
   :widths: 10 22 68

   * - Bits
     - Field
     - Description
   * - 1:0
     - RUN_STATE
     - 0 HOLD, 1 DRAIN, 2 RUN
   * - 5:4
     - OBS_ELEM
     - Element the receiver observes
   * - 6
     - OBS_SETTLED
     - The switch has settled on OBS_ELEM
   * - 8
     - WINDOW_OPEN
     - A window is open
   * - 9
     - TAIL_PENDING
     - A closed window is in its tail guard

6.9 Element status
------------------

Element e has a block of 0x40 words at 0x1100 + 0x40·e. Table 18 gives the
offsets within the block. Words at offsets 0x10 to 0x2F are two-word
registers. All are read only and show the live value of the controller's
bank and output stage. SKEW_CODE holds the last code driven on obs_skew while
the element was observed and settled (32 after reset), and PHI_SHIFT the
phi scale p of the element's most recent window that completed its phi scale
block (0 after reset).

.. list-table:: Table 18. Element status, offsets from 0x1100 + 0x40·e
   :header-rows: 1
   :widths: 10 18 10 62

   * - Offset
     - Name
     - Bits
     - Description
   * - 0x00
     - STATE
     - 15:0
     - Mode and flags (Table 19)
   * - 0x01
     - DAC_I
     - 7:0
     - Code on dac_i
   * - 0x02
     - DAC_Q
     - 7:0
     - Code on dac_q
   * - 0x03
     - CODE_I
     - 7:0
     - Committed I code, taken by the DAC at the next load
   * - 0x04
     - CODE_Q
     - 7:0
     - Committed Q code
   * - 0x05
     - GOOD_I
     - 7:0
     - Last-good I code
   * - 0x06
     - GOOD_Q
     - 7:0
     - Last-good Q code
   * - 0x07
     - SKEW_CODE
     - 5:0
     - Skew code of the element
   * - 0x08
     - RES_I
     - 13:0
     - Accumulator residual of the I axis, signed, 2^-12 code
   * - 0x09
     - RES_Q
     - 13:0
     - Accumulator residual of the Q axis, signed, 2^-12 code
   * - 0x0A
     - K_EXP
     - 5:0
     - Exponent of K, signed
   * - 0x0B
     - RESID_REF
     - 15:0
     - Poor-fit reference of the element, a residual fraction in units of
       2^-16
   * - 0x0C
     - PHI_SHIFT
     - 3:0
     - Phi scale p of the element's most recent window that completed its
       scale block, 0 to 15 (Front End Specification, section 9.3)
   * - 0x0D
     - TRIP_CAUSE
     - 2:0
     - Cause of the last watchdog trip: 0 none, 1 one-window metric test,
       2 ADAPT limit, 3 growth of the filtered error, 4 bound test of
       either axis (Controller Specification)
   * - 0x10
     - ERR_I
     - 20:0
     - Code-domain error e of the I axis at the last update, signed,
       2^-12 code
   * - 0x12
     - ERR_Q
     - 20:0
     - Code-domain error e of the Q axis, signed, 2^-12 code
   * - 0x14
     - GOOD_METRIC
     - 31:0
     - Last-good metric
   * - 0x16
     - J00
     - 23:0
     - Jacobian d r3.re / d code_i, signed, 2^-24 r3 per code
   * - 0x18
     - J01
     - 23:0
     - Jacobian d r3.re / d code_q
   * - 0x1A
     - J10
     - 23:0
     - Jacobian d r3.im / d code_i
   * - 0x1C
     - J11
     - 23:0
     - Jacobian d r3.im / d code_q
   * - 0x1E
     - K00
     - 17:0
     - Inverse Jacobian mantissa, row I, column r3.re, signed.
       K(i,j) = k(i,j)·2^(K_EXP - 17) codes per r3 LSB.
   * - 0x20
     - K01
     - 17:0
     - Inverse Jacobian mantissa, row I, column r3.im
   * - 0x22
     - K10
     - 17:0
     - Inverse Jacobian mantissa, row Q, column r3.re
   * - 0x24
     - K11
     - 17:0
     - Inverse Jacobian mantissa, row Q, column r3.im
   * - 0x26
     - LOAD_COUNT
     - 31:0
     - DAC loads of the element since reset, wrapping
   * - 0x28
     - FILT_I
     - 20:0
     - Filtered code-domain error of the I axis, signed, 2^-12 code
   * - 0x2A
     - FILT_Q
     - 20:0
     - Filtered code-domain error of the Q axis, signed, 2^-12 code
   * - 0x2C
     - CENTRE_ERR_I
     - 20:0
     - Error e_c of the I axis at the identification centre, signed,
       2^-12 code
   * - 0x2E
     - CENTRE_ERR_Q
     - 20:0
     - Error e_c of the Q axis at the identification centre, signed,
       2^-12 code

Table 19 gives the fields of STATE.

.. list-table:: Table 19. Fields of the element STATE register
   :header-rows: 1
   :widths: 10 22 68

   * - Bits
     - Field
     - Description
   * - 2:0
     - MODE
     - 0 DISABLED, 1 SKEW, 2 IDENTIFY, 3 ADAPT, 4 TRACK, 5 PARKED
   * - 4
     - ALARM
     - Controller alarm of the element
   * - 5
     - LOAD_PENDING
     - A committed code differs from the DAC code
   * - 6
     - HELD_I
     - The I axis was held at a bound at the last update
   * - 7
     - HELD_Q
     - The Q axis was held at a bound at the last update
   * - 10:8
     - IDENT_STEP
     - Identification step, as in the Controller Specification
   * - 14:12
     - MU_LOG2
     - Current step exponent m, μ = 2^-m
   * - 15
     - REF_VALID
     - The poor-fit reference of the element is seeded (RESID_REF holds it)

6.10 Last verdict and qualifier statistics
------------------------------------------

Table 20 lists the registers that hold the last verdict of the qualifier and
the statistics of its window. They are captured together in the cycle of the
verdict, and are not captured while CTRL.TLM_HOLD is set. The qualifier keeps
its statistics over an aborted window, so the statistics of an abort verdict
are those of the last closed window. An aborted window's verdict can come
while the closed window before it still waits for its verdict (Qualifier
Specification, verdict timing). The statistics of that abort verdict are then
those of the waiting window, except BLOCK_DEV_MAX, which is loaded with the
closed window's verdict and still holds the value of the closed window
before it. VERDICT_SEQ can therefore read a higher sequence number before a
lower one. All are read only.

.. list-table:: Table 20. Last verdict and qualifier statistics
   :header-rows: 1
   :widths: 10 16 10 64

   * - Address
     - Name
     - Bits
     - Description
   * - 0x2000
     - VERDICT
     - 14:0
     - ACCEPT in bit 0, BLOCK_STEP in bit 1, primary cause in bits 7:3,
       element in bits 9:8, window exponent L in bits 14:10
   * - 0x2001
     - VERDICT_SEQ
     - 11:0
     - Sequence number of the window in bits 7:0, phi scale p in bits 11:8.
       p is 0 for a window aborted within its phi scale block.
   * - 0x2002
     - CAUSE_MASK
     - 15:0
     - Every failed test of causes 0 to 15, bit c for cause c
   * - 0x2003
     - GAIN_DEV_MAX
     - 7:0
     - Largest segment gain deviation, signed, 1/64 octave
   * - 0x2004
     - BLOCK_DEV_MAX
     - 7:0
     - Largest short-block gain deviation, signed, 1/64 octave
   * - 0x2005
     - CAUSE_MASK_HI
     - 2:0
     - Every failed test of causes 16 to 18, bit c - 16 for cause c
   * - 0x2010
     - PWR_X
     - 19:0
     - Mean \|x\|^2, counts squared
   * - 0x2012
     - PWR_Y
     - 19:0
     - Mean \|y\|^2, counts squared
   * - 0x2014
     - PEAK_X
     - 19:0
     - Peak \|x\|^2, counts squared
   * - 0x2016
     - CLIP_PAIR
     - 16:0
     - Clipped pairs
   * - 0x2018
     - OCC_COUNT
     - 16:0
     - Pairs in bin OCC_BIN or above
   * - 0x2020 + 2·r
     - CLIP_RAIL(r)
     - 16:0
     - Rail hits of rail r: 0 ref_i, 1 ref_q, 2 obs_i, 3 obs_q

Table 21 gives the cause codes, in the qualifier's priority order. Cause 0
is an accept.

.. list-table:: Table 21. Cause codes
   :header-rows: 1
   :widths: 10 22 68

   * - Code
     - Name
     - Window
   * - 1
     - ABORT
     - Out-of-service slot before the Nth pair
   * - 2
     - HALT
     - Stopped by the sequencer in its tail guard
   * - 3
     - TAIL
     - Out-of-service slot in the tail guard
   * - 4
     - OVERRUN
     - Closed while the previous snapshot was held
   * - 5
     - GAP
     - A segment below GAP_FLOOR
   * - 6
     - GAIN_STEP
     - A segment gain deviation above GAIN_TOL
   * - 7
     - CLIP
     - Clipped fraction above CLIP_FRAC
   * - 8
     - POWER_LOW
     - Mean power below PWR_MIN
   * - 9
     - POWER_HIGH
     - Mean power above PWR_MAX
   * - 10
     - PAPR_LOW
     - Peak-to-average ratio below PAPR_MIN
   * - 11
     - PAPR_HIGH
     - Peak-to-average ratio above PAPR_MAX
   * - 12
     - OCCUPANCY
     - Fewer than OCC_MIN occupied pairs
   * - 13
     - PHI_SAT
     - A phi component saturated on an unclipped pair
   * - 14
     - PHI_SCALE
     - Peak phi below the scale block's prediction by more than the headroom
       plus one step, or a mean level whose own scale lies two or more
       steps above p
   * - 15
     - GAP_RUN
     - A run of GAP_RUN or more in-service pairs below the gap floor
   * - 16
     - DC
     - A rail's DC-corrected sum above DC_LIMIT
   * - 17
     - CREST
     - A segment crest factor below CREST_MIN
   * - 18
     - BLOCK_LEVEL
     - A block-level step of x above LEVEL_TOL

CAUSE_MASK and CAUSE_MASK_HI are two one-word registers, captured together
with the rest of the verdict. A host that needs both from one verdict reads
them under CTRL.TLM_HOLD, as it does for the other verdict words.

BLOCK_STEP marks an accepted window that failed the short-block gain test.
It is not a cause, because such a window is solved and ends with the solver
status BLOCK_STEP (Table 23).

6.11 Histogram copy
-------------------

Bin b (0 to 63) of the histogram copy is a two-word register at 0x2100 + 2·b
holding a 17-bit count. The copy holds the last closed window and is not
replaced while CTRL.TLM_HOLD is set, so a host reads a whole histogram by
setting TLM_HOLD, reading the 128 words and clearing TLM_HOLD.

6.12 Per-result telemetry
-------------------------

The telemetry snapshot is captured in the cycle of every window result of
the solver (Jacobian jobs excluded), whatever its status. The codes and
errors are those of the result's element in that cycle, before the
controller applies the result, so ERR_I and ERR_Q belong to the previous
update. While CTRL.TLM_HOLD is set the snapshot is not captured and
TLM_MISSED counts the results that were not captured. Table 22 lists the
registers, all read only.

.. list-table:: Table 22. Per-result telemetry
   :header-rows: 1
   :widths: 10 16 10 64

   * - Address
     - Name
     - Bits
     - Description
   * - 0x2200
     - TLM_INFO
     - 15:0
     - Solver status in bits 2:0, SEEDING in bit 3, element in bits 5:4,
       element mode in bits 10:8, phi scale p in bits 15:12
   * - 0x2201
     - TLM_SEQ
     - 7:0
     - Sequence number of the window
   * - 0x2202
     - TLM_RHO2
     - 15:0
     - Coherence ρ², unsigned, 2^-16
   * - 0x2203
     - TLM_RESID
     - 15:0
     - Residual fraction, unsigned, 2^-16
   * - 0x2204
     - TLM_CODE_I
     - 7:0
     - Committed I code of the element
   * - 0x2205
     - TLM_CODE_Q
     - 7:0
     - Committed Q code of the element
   * - 0x2210
     - TLM_R3_RE
     - 23:0
     - r3, real part, signed, 2^-20
   * - 0x2212
     - TLM_R3_IM
     - 23:0
     - r3, imaginary part, signed, 2^-20
   * - 0x2214
     - TLM_ERR_I
     - 20:0
     - Code-domain error of the I axis, signed, 2^-12 code
   * - 0x2216
     - TLM_ERR_Q
     - 20:0
     - Code-domain error of the Q axis, signed, 2^-12 code
   * - 0x2218
     - TLM_MISSED
     - 31:0
     - Results not captured during TLM_HOLD, wrapping

Table 23 gives the solver status codes of TLM_INFO and the status counters.

.. list-table:: Table 23. Solver status codes
   :header-rows: 1
   :widths: 10 22 68

   * - Code
     - Name
     - Result
   * - 0
     - OK
     - Solved, passed to the controller
   * - 1
     - SINGULAR
     - Ill-conditioned, det(G) < τ·A·C
   * - 2
     - RANGE
     - r3 out of range
   * - 3
     - RESIDUAL
     - Poor fit, residual fraction above λ
   * - 4
     - JAC_OK
     - Jacobian inverted
   * - 5
     - JAC_ILL
     - Jacobian rejected
   * - 6
     - BLOCK_STEP
     - Solved, but the qualifier's short-block gain test failed, so the
       controller never uses it

SEEDING marks a window result whose element's poor-fit reference was still
collecting, which the controller never applies as an ADAPT or TRACK update.

6.13 Event counters
-------------------

Every event counter is a 32-bit two-word register that wraps and is cleared
by COMMAND.CNT_CLEAR. Table 24 lists them. Every window that opens ends in
exactly one outcome, counted once in OUTCOMES and once in either the cause
counter of its verdict (a reject) or the status counter of its solve (an
accept), so once the engine is idle OUTCOMES equals the sum of CNT_CAUSE(1)
to CNT_CAUSE(18), CNT_STATUS(0) to CNT_STATUS(3) and CNT_STATUS(6).

.. list-table:: Table 24. Event counters
   :header-rows: 1
   :widths: 12 20 68

   * - Address
     - Name
     - Counts
   * - 0x3000
     - CNT_WINDOWS
     - Windows opened. A window is counted five cycles after the cycle in
       which its first pair is on the ADC ports.
   * - 0x3002
     - CNT_OUTCOMES
     - Verdicts, one per opened window
   * - 0x3004
     - CNT_ACCEPTS
     - Accepting verdicts
   * - 0x3006
     - CNT_UPDATES
     - Controller updates
   * - 0x3008
     - CNT_STALE
     - Results dropped by the controller as stale
   * - 0x300A
     - CNT_LOADS
     - Controller load events
   * - 0x300C
     - CNT_IDENT_DONE
     - Identifications done
   * - 0x300E
     - CNT_IDENT_FAIL
     - Identifications failed
   * - 0x3010
     - CNT_ROLLBACKS
     - Watchdog rollbacks
   * - 0x3012
     - CNT_CONVERGE
     - TRACK entries
   * - 0x3014
     - CNT_ALARMS
     - Alarm events
   * - 0x3016
     - CNT_SWITCHES
     - Element switches of the coupler
   * - 0x3018
     - CNT_HOLDS
     - Entries into HOLD
   * - 0x301A
     - CNT_RESEEDS
     - Reseeds of a poor-fit reference after POOR_FIT_RESEED consecutive
       poor fits
   * - 0x3040 + 2·c
     - CNT_CAUSE(c)
     - Rejecting verdicts with primary cause c, c from 1 to 13 (Table 21)
   * - 0x3070 + 2·(c - 14)
     - CNT_CAUSE(c)
     - Rejecting verdicts with primary cause c, c from 14 to 18 (Table 21)
   * - 0x3060 + 2·s
     - CNT_STATUS(s)
     - Solver results with status s, s from 0 to 6 (Table 23)

The starvation test of IRQ_STATUS.STARVE counts window outcomes other than a
solved window, that is rejecting verdicts and solver results with status 1 to
3 or 6. A result with status 0 sets the count to zero. The count saturates at
STARVE_LIMIT and stays there until the next solved window. The bit is set
when an outcome moves the count onto the limit. After a limit below the
count is written, the next outcome does so unless it or another outcome of
its cycle is a solved window. A limit written equal to the count does not set
the bit, and the bit then stays clear until a solved window restarts the
count. A limit of 0 holds the count at 0. The bit is never set in a cycle
without a window outcome.

7. Concurrent Requests
======================

Table 25 gives the outcome wherever two requests meet on one register or
resource. Cycle refers to the rising edge of clk at which a write takes
effect (edge E + 3 of section 4.2).

.. list-table:: Table 25. Concurrent requests
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Event and W1C write of the same IRQ_STATUS or ERROR bit in one cycle
     - The bit stays set. The event is not lost.
   * - Event in the cycle of the CNT_CLEAR edge
     - The counter reads 0 afterwards, and that event is not counted.
   * - Result or verdict in the cycle TLM_HOLD is set
     - Captured. Results and verdicts from the next cycle on are not
       captured, and each such result adds one to TLM_MISSED.
   * - STARVE_LIMIT write and a window outcome in one cycle
     - The outcome is counted and judged against the old limit. The new
       limit applies from the next outcome.
   * - Solved window and another window outcome in one cycle
     - The starvation count starts again from zero and then counts the
       other outcome (section 6.13).
   * - Register read while the engine updates it
     - The read returns the value held in the clk cycle of its fetch, one
       SCLK period before its first bit is driven (section 4.1).
   * - Write of a locked register
     - Dropped, ERROR.LOCKED_WRITE set (section 5.3).
   * - Host write of a configuration field while a window is open
     - Window-shaping fields (front end and qualifier) are sampled when a
       window opens, so the write applies from the next window. Solver and
       controller fields apply from the next result that reads them.
   * - IDENT_AVG_LOG2 written while an element identifies
     - The element keeps the value that it sampled at the start of its
       identification for the end of every point, the Jacobian columns and
       the centre error, so the new value applies from its next
       identification start or restart (Controller Specification,
       section 6.1). In Nisida-DPD-4 each element samples at its own start.
   * - TRACK_HYST written while an element is in TRACK
     - Applies from the next update of the element. A residual left by an
       earlier update can lie beyond the new 0.5 + h until that update, which
       brings it inside (Controller Specification, section 5.2).
   * - TX_DELAY written while windows are enabled, or within 64 cycles after
       the engine leaves RUN
     - The front end keeps the delay in use until the window enable has been
       low for 64 cycles and then applies the new value, so no window opens
       in HOLD and no control entry is repeated or skipped (Front End
       Specification, section 3).
   * - SKEW_START(e) written while a skew search of element e runs or after
       it has ended
     - The search and the code it found are unchanged. The value is the
       start code of the next search, and obs_skew follows it again once the
       element is disabled.
   * - SKEW_EN written while elements are enabled
     - Read only when an enable is accepted, so it applies from the next
       enable.
   * - Two-word register written while a unit reads it
     - Both halves change in one cycle, so a unit never sees half a value.
   * - Two-word register read while the engine updates it
     - The low word read latches the high word in the same cycle, so the
       two words belong to one value.
   * - Setting CTRL.ENABLE bit e
     - The sequencer checks the start codes and bounds. If they hold, it
       enables the element, loads its codes, residuals and last-good codes
       from the start codes and makes a load pending. Otherwise the
       element stays DISABLED and ENABLE_REFUSED bit e is set.
   * - CTRL.FREEZE set while a window is open
     - The sequencer enters HOLD as for tx_en low. The framer stops, the
       open window aborts, a window in its tail guard is rejected with cause
       HALT, and results that complete before HOLD is reached are applied.
   * - CTRL.FREEZE set or CTRL.ENABLE bit e cleared during IDENTIFY
     - The identification is abandoned, its Jacobian job cancelled and the
       centre code committed. Until the freeze ends or the element is
       enabled again, only restoring loads are granted.
   * - rst_n asserted mid-frame
     - The frame is lost, the partial word is discarded, and the slave
       waits for spi_cs_n high before the next frame (section 3).
   * - spi_cs_n rises mid-word
     - The partial word is discarded. A write frame keeps its completed
       words.
