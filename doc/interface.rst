polska-dsp interface specification
==================================

polska-dsp is a dual-polarization QPSK coherent receiver. It takes four converter
lanes at 61.44 GS/s, recovers two polarizations of 30.5 GBaud QPSK and delivers
5-bit LLR pairs with erasure flags to an external FEC over one AXI4-Stream. This
document is what a verifier needs to build a reference model and tests without
reading the RTL. Each unit's section gives its numeric definitions once.

Everything runs on one clock, ``i_clk``, at 384 MHz. Every figure below is for the
default ``LANES`` of 80 unless it names another value.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``LANES``
     - 80
     - symbols per clock per polarization, any divisor of 320 (4, 16 and 80 are tested)
   * - ``ENABLE_CDC``
     - 1
     - 0 replaces pdsp_cdc by a wire, dispersion registers read as zero and the CD
       scan is skipped
   * - ``ENABLE_MON``
     - 1
     - 0 removes pdsp_mon, its registers read as zero and capture is absent
   * - ``EGRESS_DEPTH``
     - 80
     - elastic buffer depth in stream beats
   * - ``EQ_TAPS``
     - 15
     - taps per equalizer filter, reduced only for layout runs
   * - ``CDC_POINTS``
     - 1024
     - overlap-save block, overlap 3/8 and new samples 5/8 of it, reduced only for
       layout runs

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - description
   * - ``i_clk``
     - in
     - 1
     - the only clock
   * - ``i_rst_n``
     - in
     - 1
     - synchronous active-low reset, asserted and deasserted synchronously to ``i_clk``
   * - ``i_adc_xi``, ``i_adc_xq``, ``i_adc_yi``, ``i_adc_yq``
     - in
     - 2·LANES × 8
     - converter samples, two's complement, element 0 oldest, every clock
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1
     - APB4 control
   * - ``i_paddr``
     - in
     - 12
     - byte address, word aligned
   * - ``i_pwdata``, ``o_prdata``
     - in, out
     - 32
     - APB4 data
   * - ``i_pstrb``
     - in
     - 4
     - byte write strobes, honoured
   * - ``i_pprot``
     - in
     - 3
     - accepted and ignored
   * - ``o_pready``
     - out
     - 1
     - low during ``i_rst_n``, high in every access phase otherwise
   * - ``o_pslverr``
     - out
     - 1
     - high in the access phase of an access to an unmapped address
   * - ``o_irq``
     - out
     - 1
     - level interrupt, OR of enabled pending sources
   * - ``o_tvalid``, ``i_tready``
     - out, in
     - 1
     - AXI4-Stream handshake
   * - ``o_tdata``
     - out
     - 2·LANES × 16
     - one 16-bit slot per symbol, slots 0 to LANES−1 carry X, the next LANES carry Y
   * - ``o_tkeep``
     - out
     - 2·LANES × 2
     - byte enables, set in pairs for whole slots
   * - ``o_tlast``
     - out
     - 1
     - last beat of a superframe
   * - ``o_tuser``
     - out
     - 2
     - bit 0 first beat of a superframe, bit 1 previous superframe truncated

A stream slot carries the LLR of bit 0 in bits 4:0, the LLR of bit 1 in bits 9:5
and the erasure flag in bit 10. Bits 15:11 are zero. Both polarizations of a beat
carry the same number of symbols. The stream, its stall contract and the overflow
rules are given in the egress section.

Line frame and LLR convention
-----------------------------

A superframe is 65,536 symbols per polarization. The symbol index ``s`` runs from
0 to 65,535. Symbols with ``s < 128`` form the header, symbols with ``s ≥ 128``
and ``s mod 64 = 63`` are pilots, and every other symbol is payload, so a
superframe carries 1,022 pilots and 64,386 payload symbols per polarization.

Header and pilot symbols come from one LFSR per polarization with the polynomial
x^15 + x^14 + 1. The state is reloaded with the polarization's seed at ``s = 0``
(X 0x6E01, Y 0x5EED). For each header or pilot symbol the LFSR is stepped twice.
Each step outputs the old state bit 14 and shifts left, with bit 14 XOR bit 13
entering at bit 0. The first output is b0 and the second b1, and the symbol is
(1 − 2·b0) + j(1 − 2·b1). Payload symbols use the same mapping for their two bits.

Every LLR in the design is positive when the bit is more likely 0. An erased symbol
carries LLRs of zero and its erasure flag.

Streams between units
---------------------

Units pass valid-only beats. A beat is one clock with ``valid`` high and either
2·LANES samples per polarization (ingress, cdc and tr) or LANES symbols per
polarization (from the equalizer on), in time order from lane 0. Nothing upstream
of egress can stall, because the converters cannot. The timing recovery gearbox is
the only source of bubbles, which are whole clocks with ``valid`` low, and every
later unit keeps the order of beats and passes bubbles through. Each beat carries
the side data its consumers need: from the equalizer on a 6-bit beat tag, the
frequency estimate applied to the beat and a step flag (``beat_side_t``). The
stream records are defined in the package ``pdsp_pkg``.

.. list-table::
   :header-rows: 1

   * - from
     - to
     - per beat
     - per symbol or sample
   * - ingress, cdc
     - cdc, tr
     - valid
     - ``sample_t``, 10-bit I and Q
   * - tr
     - eq
     - valid
     - ``sample_t`` at 2 samples per symbol
   * - eq
     - foe
     - valid, tag
     - ``eq_sample_t``, 12-bit I and Q
   * - foe
     - cpe
     - valid, ``beat_side_t``
     - ``polar_t``, angle and magnitude
   * - cpe
     - unwrap
     - valid, ``beat_side_t``
     - ``cpe_sym_t``, adds the phase estimate modulo π/2
   * - unwrap
     - frame
     - valid, ``beat_side_t``
     - ``soft_sym_t``, decision, two 8-bit LLRs, jump reliability
   * - unwrap
     - eq, foe
     - valid, tag
     - ``fb_sym_t``, carrier phase and decision fed back
   * - frame
     - egress
     - valid, superframe index of lane 0
     - ``frame_sym_t``, two LLRs, erasure and keep

Angles are unsigned, 1,024 steps per turn (π/2 is 256). The frequency estimate
ω̂T is signed, 65,536 steps per turn per symbol, and stays within ±8,191 (inside
±π/4).

Unit specifications
-------------------

.. include:: interface/registers.rst
.. include:: interface/reset.rst
.. include:: interface/ingress.rst
.. include:: interface/cdc.rst
.. include:: interface/tr.rst
.. include:: interface/eq.rst
.. include:: interface/foe.rst
.. include:: interface/cpe.rst
.. include:: interface/unwrap.rst
.. include:: interface/frame.rst
.. include:: interface/egress.rst
.. include:: interface/acq.rst
.. include:: interface/mon.rst
.. include:: interface/errors.rst
