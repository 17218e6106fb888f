Registers (pdsp_csr)
--------------------

pdsp_csr is an APB4 slave with a 12-bit byte address and 32-bit registers. It
holds the configuration of every unit as a shadow set and an active set, shows
live status, keeps saturating event counters and raises one level interrupt.
Software sees the same map through the register header ``sw/pdsp_regs.h``, which
is generated from the table in ``sw/gen_regs.py``.

APB4 access
~~~~~~~~~~~

We decode ``PADDR[11:2]`` and ignore ``PADDR[1:0]``. ``PPROT`` is accepted and
ignored. A transfer completes in its first access phase (``PSEL`` and ``PENABLE``
high), so there are no wait states.

- ``PREADY`` is low while ``i_rst_n`` is low and high otherwise. Nothing is written
  and ``PRDATA`` is zero while it is low.
- ``PSLVERR`` is high in the access phase of a read or write to an address that is
  not in the map below. Such a write changes nothing and such a read returns zero.
  ``PSLVERR`` is low for every mapped address, including writes to read-only
  registers, which are ignored.
- A write changes only the bytes whose ``PSTRB`` bit is set. This holds for every
  kind of field: a command, clear or reset bit in a byte without its strobe is not
  acted on. ``PSTRB`` is ignored on reads.
- ``PRDATA`` is driven in the access phase from the state of that clock. Bits that
  the map does not list read as zero.
- A write takes effect at the end of its access phase, so a read in the next
  transfer returns the new value.

The datapath reset does not reset pdsp_csr, and an access in the first clock
after either reset ends completes normally (see the reset section).

Access types
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - type
     - read
     - write
   * - RW
     - last written value (for configuration, the shadow value)
     - stores the value
   * - RO
     - live value
     - ignored
   * - W1C
     - pending bit
     - 1 clears the bit, 0 has no effect
   * - W1P
     - zero
     - 1 starts a one-clock action in the next clock, 0 has no effect
   * - RWH
     - 1 while the datapath reset is held
     - stores the software request (see CTRL)

Map
~~~

.. list-table::
   :header-rows: 1

   * - offset
     - register
     - contents
   * - 0x000 to 0x024
     - ID, VERSION, BUILD, CTRL, STATE, IRQ_STATUS, IRQ_ENABLE
     - identity, control, interrupt
   * - 0x100 to 0x1B0
     - ING_CTRL to MON_CTRL
     - shadowed configuration
   * - 0x200 to 0x284
     - ING_STATUS to ACQ_SCAN_RESULT
     - live status
   * - 0x300 to 0x32C
     - CNT_OVERFLOW to CNT_ACQ_WATCHDOG
     - counter snapshots
   * - 0x400 to 0x428
     - MON_ERR_POWER to MON_CAP_DATA
     - monitor

Every offset not listed in the tables below is unmapped.

Identity and control
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - register
     - bits
     - field
     - access
     - reset
     - description
   * - 0x000
     - ID
     - 31:0
     - ID
     - RO
     - 0x50445350
     - ``BLOCK_ID``, ASCII "PDSP"
   * - 0x004
     - VERSION
     - 31:0
     - VERSION
     - RO
     - 0x00010000
     - ``BLOCK_VERSION``
   * - 0x008
     - BUILD
     - 0
     - CDC
     - RO
     - ``ENABLE_CDC``
     - pdsp_cdc is present
   * -
     -
     - 1
     - MON
     - RO
     - ``ENABLE_MON``
     - pdsp_mon is present
   * - 0x010
     - CTRL
     - 0
     - COMMIT
     - W1P
     - 0
     - copy the whole shadow set to the active set
   * -
     -
     - 1
     - SNAPSHOT
     - W1P
     - 0
     - copy every counter to its snapshot and clear it
   * -
     -
     - 2
     - DP_RESET
     - RWH
     - 0
     - datapath reset request, reads 1 while the reset is held
   * -
     -
     - 3
     - CAP_ARM
     - W1P
     - 0
     - one-clock pulse on ``o_cap_arm`` (ignored when ``ENABLE_MON`` is 0)
   * - 0x014
     - STATE
     - 0
     - DP_HELD
     - RO
     - 0
     - the datapath reset is held (same as CTRL.DP_RESET)
   * -
     -
     - 1
     - EGRESS_RST_DONE
     - RO
     - 0
     - ``i_egress_rst_done``, egress is in its own reset
   * -
     -
     - 2
     - TRUNC_PENDING
     - RO
     - 0
     - the next superframe delivered carries ``tuser[1]``
   * - 0x020
     - IRQ_STATUS
     - 14:0
     - (sources)
     - W1C
     - 0
     - pending interrupt sources, see below
   * - 0x024
     - IRQ_ENABLE
     - 14:0
     - ENABLE
     - RW
     - 0
     - bit *i* enables source *i* onto ``o_irq``

A W1P bit acts in the clock after the access phase that wrote it: COMMIT and
SNAPSHOT copy at the end of that clock, and ``o_cap_arm`` is high for that one
clock. Writing several W1P bits at once performs each action.

Configuration
~~~~~~~~~~~~~

Every configuration field is RW and has a shadow and an active copy. A write
changes the shadow copy, and a read returns it. CTRL.COMMIT copies every shadow
field into the active copy (``o_cfg``) at the end of one clock. The active copy is
not readable. Each unit takes the new values at its own safe boundary, which its
section states. Shadow and active copies both reset to the values below, which
are the settings for normal operation at 30.5 GBaud. The cfg column names the
field of ``cfg_t``. Signed fields are two's complement.

.. list-table::
   :header-rows: 1

   * - offset
     - register
     - bits
     - cfg field
     - reset
   * - 0x100
     - ING_CTRL
     - 3:0
     - ``ingress.dc_shift``
     - 10
   * -
     -
     - 7:4
     - ``ingress.gain_shift``
     - 8
   * -
     -
     - 11:8
     - ``ingress.iq_shift``
     - 10
   * -
     -
     - 15:12
     - ``ingress.los_window``
     - 10
   * -
     -
     - 16
     - ``ingress.freeze``
     - 0
   * - 0x104
     - ING_GAIN
     - 15:0
     - ``ingress.gain_target``
     - 0x1000
   * - 0x108
     - ING_SKEW_X
     - 8:0
     - ``ingress.skew[0]`` (XI)
     - 0
   * -
     -
     - 24:16
     - ``ingress.skew[1]`` (XQ)
     - 0
   * - 0x10C
     - ING_SKEW_Y
     - 8:0
     - ``ingress.skew[2]`` (YI)
     - 0
   * -
     -
     - 24:16
     - ``ingress.skew[3]`` (YQ)
     - 0
   * - 0x110
     - ING_LOS
     - 15:0
     - ``ingress.los_on``
     - 64
   * -
     -
     - 31:16
     - ``ingress.los_off``
     - 128
   * - 0x120
     - CDC
     - 15:0
     - ``cdc.disp`` (ps/nm)
     - 0
   * -
     -
     - 16
     - ``cdc.bypass``
     - 0
   * -
     -
     - 24:17
     - ``cdc.recentre``, carrier distance in 60 MHz bins that starts a
       re-centre, 0 disables (pdsp_cdc, "Re-centring")
     - 13
   * - 0x130
     - TR_LOOP
     - 4:0
     - ``tr.kp_shift``
     - floor(log2(32·LANES)) + 3 (14 at 80 lanes, 12 at 16, 10 at 4)
   * -
     -
     - 12:8
     - ``tr.ki_shift``
     - 18
   * -
     -
     - 20:16
     - ``tr.metric_window``
     - 12
   * - 0x134
     - TR_LOCK
     - 15:0
     - ``tr.lock_thresh``
     - 6,554
   * - 0x140
     - EQ_STEP
     - 4:0
     - ``eq.mu_cma_shift``
     - 8
   * -
     -
     - 12:8
     - ``eq.mu_dd_shift``
     - 9
   * -
     -
     - 19:16
     - ``eq.block_shift``
     - 1
   * -
     -
     - 28:24
     - ``eq.leak_shift``
     - 20
   * - 0x144
     - EQ_CMA
     - 15:0
     - ``eq.cma_radius``
     - 8,192
   * -
     -
     - 19:16
     - ``eq.cma_blocks``
     - 8
   * - 0x148
     - EQ_LIMIT
     - 15:0
     - ``eq.tap_limit``
     - 16,384
   * -
     -
     - 31:16
     - ``eq.err_limit``
     - 60,000
   * - 0x14C
     - EQ_GUARD
     - 3:0
     - ``eq.div_blocks``
     - 8
   * -
     -
     - 31:16
     - ``eq.sing_thresh``
     - 3,277
   * - 0x150
     - FOE_GAIN
     - 3:0
     - ``foe.m``
     - 8
   * -
     -
     - 11:8
     - ``foe.m_fast``
     - 1
   * -
     -
     - 23:16
     - ``foe.bound_updates``
     - 16
   * -
     -
     - 24
     - ``foe.aposteriori``
     - 0
   * - 0x154
     - FOE_THRESH
     - 9:0
     - ``foe.fast_thresh``
     - 64
   * -
     -
     - 25:16
     - ``foe.step_thresh``
     - 64
   * - 0x158
     - FOE_LOCK
     - 9:0
     - ``foe.lock_on``
     - 52
   * -
     -
     - 25:16
     - ``foe.lock_off``
     - 56
   * - 0x15C
     - FOE_FOLLOW
     - 9:0
     - ``foe.follow_level``
     - 0
   * - 0x160
     - UNWRAP
     - 3:0
     - ``unwrap.snr_shift``
     - 8
   * -
     -
     - 15:8
     - ``unwrap.llr_target``
     - 64
   * - 0x170
     - FRAME
     - 7:0
     - ``frame.hdr_thresh``
     - 96
   * -
     -
     - 11:8
     - ``frame.miss_limit``
     - 3
   * -
     -
     - 23:16
     - ``frame.rel_thresh``
     - 40
   * -
     -
     - 27:24
     - ``frame.erase_half``
     - 4
   * - 0x174
     - FRAME_LOC
     - 7:0
     - ``frame.loc_margin``
     - 32
   * - 0x180
     - EGRESS
     - 2:0
     - ``egress.llr_shift``
     - 3
   * - 0x190
     - ACQ_CTRL
     - 0
     - ``acq.skip_scan``
     - 0
   * -
     -
     - 14:8
     - ``acq.hold``
     - 0
   * - 0x194
     - ACQ_SCAN_RANGE
     - 15:0
     - ``acq.scan_min`` (ps/nm)
     - 0xB1E0 (−20,000)
   * -
     -
     - 31:16
     - ``acq.scan_max`` (ps/nm)
     - 0x4E20 (20,000)
   * - 0x198
     - ACQ_SCAN_STEP
     - 15:0
     - ``acq.coarse_step`` (ps/nm)
     - 1000
   * -
     -
     - 31:16
     - ``acq.fine_step`` (ps/nm)
     - 100
   * - 0x19C
     - ACQ_SETTLE
     - 15:0
     - ``acq.settle`` (clocks)
     - 256
   * - 0x1A0
     - ACQ_WATCHDOG
     - 19:0
     - ``acq.watchdog`` (clocks)
     - 1,000,000
   * - 0x1B0
     - MON_CTRL
     - 1:0
     - ``mon.tap_point``
     - 0
   * -
     -
     - 9:8
     - ``mon.trigger``
     - 0
   * -
     -
     - 20:16
     - ``mon.accum_shift``
     - 10

The units' own sections define what each value means. The reset of ``tr.kp_shift``
follows ``LANES`` because a detector block holds 32·LANES output samples, and a
shift that grows with the block keeps the proportional correction per block near
1/8 of the timing error at every lane count. The register header gives it as
``PDSP_TR_LOOP_KP_SHIFT_RESET(lanes)``. The
ingress gain target sets 64 LSB rms per component, the level that pdsp_cdc and the
equalizer's CMA radius and step sizes are specified for. A change of a reset value
changes this table, the RTL and the register header together. The LOS window
resets to 16 clocks so that LOS is asserted while the first dark symbols are still
on their way to the frame output, as the error section explains.

Live status
~~~~~~~~~~~

Status registers are RO and show the ``status_t`` field of the same name in the
clock of the access phase. Fields marked pulse are high for one clock when their
event happens, so software sees them through the interrupt status and counters
rather than by reading them.

.. list-table::
   :header-rows: 1

   * - offset
     - register
     - bits
     - status field
   * - 0x200
     - ING_STATUS
     - 0
     - ``ingress.los``
   * - 0x204
     - ING_POWER_X
     - 15:0, 31:16
     - ``ingress.power[0]`` (XI), ``ingress.power[1]`` (XQ)
   * - 0x208
     - ING_POWER_Y
     - 15:0, 31:16
     - ``ingress.power[2]`` (YI), ``ingress.power[3]`` (YQ)
   * - 0x210
     - CDC_STATUS
     - 15:0, 16
     - ``cdc.active_disp`` (signed, not extended), ``cdc.swap`` (pulse)
   * - 0x220
     - TR_STATUS
     - 0, 1
     - ``tr.lock``, ``tr.metric_valid`` (pulse)
   * - 0x224
     - TR_RATIO
     - 31:0
     - ``tr.ratio_offset``, signed
   * - 0x228
     - TR_METRIC
     - 31:0
     - ``tr.metric``
   * - 0x230
     - EQ_STATUS
     - 0, 1, 2, 3
     - ``eq.dd``, ``eq.converged``, ``eq.diverged`` (pulse), ``eq.singular`` (pulse)
   * - 0x234
     - EQ_POWER
     - 15:0, 31:16
     - ``eq.tap_energy``, ``eq.err_power``
   * - 0x240
     - FOE_STATUS
     - 0, 1, 2
     - ``foe.lock``, ``foe.lock_lost`` (pulse), ``foe.bound_restart`` (pulse)
   * - 0x244
     - FOE_FREQ
     - 31:0
     - ``foe.freq``, signed
   * - 0x250
     - UNWRAP_STATUS
     - 15:0
     - ``unwrap.snr_scale``
   * - 0x260
     - FRAME_STATUS
     - 0, 1, 2, 3, 4
     - ``frame.lock``, ``frame.lock_found`` (pulse), ``frame.lock_lost`` (pulse),
       ``frame.swapped``, ``frame.pol_same`` (pulse)
   * -
     -
     - 9:8, 13:12
     - ``frame.slip``, ``frame.erased``, bit 0 X and bit 1 Y, each set in a clock
       with one or two decisions of its kind
   * -
     -
     - 17:16, 19:18
     - ``frame.rotation[0]`` (X), ``frame.rotation[1]`` (Y)
   * - 0x264
     - FRAME_SKEW
     - 7:0, 31:8
     - ``frame.skew[0]`` (X), ``frame.skew[1]`` (Y), signed
   * - 0x270
     - EGRESS_STATUS
     - 0, 1, 2
     - ``egress.overflow``, ``egress.cut``, ``egress.sf_start`` (all pulses)
   * - 0x280
     - ACQ_STATUS
     - 2:0, 4, 5, 6
     - ``acq.stage``, ``acq.tracking``, ``acq.watchdog`` (pulse), ``acq.restart``
       (pulse)
   * - 0x284
     - ACQ_SCAN_RESULT
     - 31:0
     - ``acq.scan_result``, signed

A signed status field is sign-extended over the bits the table gives it, so
TR_RATIO, FOE_FREQ and ACQ_SCAN_RESULT read as 32-bit two's complement numbers and
the two fields of FRAME_SKEW as 8-bit (X) and 24-bit (Y) ones. ``cdc.active_disp``
is the exception. It shares CDC_STATUS with ``cdc.swap`` in bit 16, so it reads as
16 bits and software sign-extends it.

Counters
~~~~~~~~

pdsp_csr counts the events below itself, so every counter exists in every build.
Each counter is 32 bits and saturates at 0xFFFFFFFF. Software reads the snapshot
registers, which CTRL.SNAPSHOT loads: in one clock every snapshot takes the
counter's value and every counter is cleared. Snapshots reset to zero. A counter
counts one per clock in which its event input is high. The slip and erasure counters
add the number of decisions of their polarization in the clock (0 to 2), because
above 64 lanes one beat can close two intervals.

.. list-table::
   :header-rows: 1

   * - offset
     - register
     - counts
   * - 0x300
     - CNT_OVERFLOW
     - ``egress.overflow``
   * - 0x304
     - CNT_CUT
     - ``egress.cut``
   * - 0x308
     - CNT_EQ_DIVERGED
     - ``eq.diverged``
   * - 0x30C
     - CNT_EQ_SINGULAR
     - ``eq.singular``
   * - 0x310
     - CNT_FOE_LOCK_LOST
     - ``foe.lock_lost``
   * - 0x314
     - CNT_FOE_BOUND
     - ``foe.bound_restart``
   * - 0x318
     - CNT_FRAME_LOSS
     - ``frame.lock_lost``
   * - 0x31C, 0x320
     - CNT_SLIP_X, CNT_SLIP_Y
     - ``frame.slip[0]``, ``frame.slip[1]``
   * - 0x324, 0x328
     - CNT_ERASED_X, CNT_ERASED_Y
     - ``frame.erased[0]``, ``frame.erased[1]``
   * - 0x32C
     - CNT_ACQ_WATCHDOG
     - ``acq.watchdog``

Interrupts
~~~~~~~~~~

A source sets its IRQ_STATUS bit in the clock after its event is seen at the csr
inputs. ``o_irq`` is high in every clock in which a bit reads 1 in both IRQ_STATUS
and IRQ_ENABLE. IRQ_ENABLE does not stop a bit
from being set. Level inputs are turned into events by comparing them with their
value in the previous clock, which resets to 0.

.. list-table::
   :header-rows: 1

   * - bit
     - field
     - event
   * - 0
     - LOS_ON
     - ``ingress.los`` rises
   * - 1
     - LOS_OFF
     - ``ingress.los`` falls
   * - 2
     - EQ_DIVERGED
     - ``eq.diverged``
   * - 3
     - EQ_SINGULAR
     - ``eq.singular``
   * - 4
     - FOE_LOCK_LOST
     - ``foe.lock_lost``
   * - 5
     - FOE_BOUND
     - ``foe.bound_restart``
   * - 6
     - FRAME_LOCK
     - ``frame.lock_found``
   * - 7
     - FRAME_LOSS
     - ``frame.lock_lost``
   * - 8
     - SLIP
     - either bit of ``frame.slip``
   * - 9
     - ERASED
     - either bit of ``frame.erased``
   * - 10
     - OVERFLOW
     - ``egress.overflow``
   * - 11
     - CUT
     - ``egress.cut``
   * - 12
     - ACQ_WATCHDOG
     - ``acq.watchdog``
   * - 13
     - ACQ_TRACKING
     - ``acq.tracking`` rises
   * - 14
     - CAP_DONE
     - ``mon.cap_done`` rises

Monitor
~~~~~~~

These registers show ``mon_status_t`` (RO) or drive the capture read port.

.. list-table::
   :header-rows: 1

   * - offset
     - register
     - bits
     - access
     - contents
   * - 0x400
     - MON_ERR_POWER
     - 31:0
     - RO
     - ``err_power``
   * - 0x404
     - MON_SIG_POWER
     - 31:0
     - RO
     - ``sig_power``
   * - 0x408
     - MON_CD_NUM
     - 31:0
     - RO
     - ``cd_num``
   * - 0x40C
     - MON_CD_DEN
     - 31:0
     - RO
     - ``cd_den``
   * - 0x410
     - MON_DGD_NUM
     - 31:0
     - RO
     - ``dgd_num``
   * - 0x414
     - MON_DGD_DEN
     - 31:0
     - RO
     - ``dgd_den``
   * - 0x418
     - MON_SLIPS
     - 15:0, 31:16
     - RO
     - ``slips[0]`` (X), ``slips[1]`` (Y)
   * - 0x41C
     - MON_ERASED
     - 31:0
     - RO
     - ``erased``
   * - 0x420
     - MON_CAP_STATUS
     - 0
     - RO
     - ``cap_done``
   * - 0x424
     - MON_CAP_ADDR
     - 12:0
     - RW, reset 0
     - capture read address
   * - 0x428
     - MON_CAP_DATA
     - 31:0
     - RO
     - ``cap_data``

A write to MON_CAP_ADDR with a strobe on byte 0 or 1 pulses ``o_cap_read`` for the
clock after its access phase, with ``o_cap_addr`` holding the new address from
that clock on. The capture word then appears in MON_CAP_DATA after the monitor's
read latency, which its section states.

Build options
~~~~~~~~~~~~~

With ``ENABLE_CDC`` at 0, the dispersion registers CDC, ACQ_SCAN_RANGE,
ACQ_SCAN_STEP, CDC_STATUS and ACQ_SCAN_RESULT read as zero and ignore writes, and
``cfg.cdc``, ``cfg.acq.scan_min``, ``cfg.acq.scan_max``, ``cfg.acq.coarse_step``
and ``cfg.acq.fine_step`` are zero. With ``ENABLE_MON`` at 0, MON_CTRL and every
register from 0x400 read as zero and ignore writes, ``cfg.mon`` holds its reset
value, CTRL.CAP_ARM has no effect and ``o_cap_read`` stays low. All of these
addresses stay mapped, so they never raise ``PSLVERR``.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - commit and a shadow write in one clock
     - The commit copies the shadow set as it was before the write. The written
       value stays in the shadow set for the next commit. One APB port cannot
       carry both in one transfer, and the commit acts in the clock after its own
       write, which is never an access phase.
   * - commit while a unit is at its boundary
     - The active set changes in one clock, so a unit sees either the whole old
       set or the whole new one.
   * - W1C write and a new event of the same bit in one clock
     - The event wins and the bit stays set.
   * - snapshot and an increment of the same counter in one clock
     - The snapshot takes the value before the increment, and the counter restarts
       at 1, so the event is not lost.
   * - saturated counter and an increment
     - The counter stays at 0xFFFFFFFF.
   * - IRQ_ENABLE written while a bit is pending
     - ``o_irq`` follows the new enable from the next clock.
   * - dispersion write or commit during a CD scan
     - The scan result belongs to pdsp_acq. A commit copies ``cdc.disp`` to the
       active set but never writes the scan result, and pdsp_cdc keeps using the
       scan result while ``use_scan`` is high.
   * - truncation set and taken in one clock
     - The set wins and TRUNC_PENDING stays 1.
   * - access in the first clock after ``i_rst_n`` rises
     - Completes with no wait state and sees reset values.
   * - access in the first clock after the datapath reset ends
     - Completes as at any other time. Status registers show the units as they
       leave reset.
   * - CTRL.DP_RESET written 0 before egress has entered its reset
     - The reset stays held and the bit reads 1 until egress reports
       ``o_dp_rst_done``. The reset section gives the sequence.
