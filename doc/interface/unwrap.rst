Unwrap and decisions (pdsp_unwrap)
----------------------------------

The unwrapper resolves the fourfold ambiguity of φ̂ with quadrant jump numbers biased
by the frequency estimate, as in Section III of the reference paper ("Frequency and
Phase Estimation for Coherent QPSK Transmission With Unlocked DFB Lasers"). It then
makes angle-based decisions, forms soft values scaled by a running SNR estimate into
8-bit LLRs, and feeds θ̂ and the decisions back to the equalizer and to pdsp_foe.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - i_cfg
     - in
     - unwrap_cfg_t
     - snr_shift and llr_target, below
   * - i_valid, i_side, i_x, i_y
     - in
     - logic, beat_side_t, cpe_sym_t [LANES]
     - beat from pdsp_cpe
   * - o_valid, o_side, o_x, o_y
     - out
     - logic, beat_side_t, soft_sym_t [LANES]
     - decisions, LLRs and jump data, side data unchanged
   * - o_fb_valid, o_fb_tag, o_fb_x, o_fb_y
     - out
     - logic, tag_t, fb_sym_t [LANES]
     - θ̂ and decision per symbol with the beat's tag
   * - o_status
     - out
     - unwrap_status_t
     - snr_scale, the scale G below

Jumps and quadrants
~~~~~~~~~~~~~~~~~~~

Per polarization, with φ̂ in units of 2π/1024 and w the beat's freq in units of
2π/65536, the biased difference is

  D(k) = 64·(φ̂(k) − φ̂(k−1)) − w

where lane 0 takes φ̂ of the last symbol of the previous valid beat. After reset the
predecessor is φ̂ = 0 and the quadrant is 0.

* n(k) = +1 if D(k) < −8192, −1 if D(k) > 8192, 0 otherwise.
* q(k) = (q(k−1) + n(k)) mod 4, with q(k−1) of lane 0 the last quadrant of the previous
  valid beat.
* θ̂(k) = (φ̂(k) + 256·q(k)) mod 1024.
* jump = (n(k) ≠ 0), rel = min(255, \|\|D(k)\| − 8192\| >> 6).

The hardware computes q as a parallel prefix over the lanes with the carry from the
previous valid beat, and it is bit-identical to the serial recursion above. The
prefix module is proved equal to the serial recursion at 4 lanes for every input
sequence by an unbounded proof (make formal), and the same property runs as a
concurrent assertion in simulation at 4, 16 and 80 lanes.

Decisions and LLRs
~~~~~~~~~~~~~~~~~~

* e = (ψ − θ̂) mod 1024, b1 = e[9], b0 = e[9] xor e[8], dec = {b1, b0}. The QPSK point of
  a symbol is I = 1 − 2·b0, Q = 1 − 2·b1.
* (C, S) = CS(e) from the table of pdsp_cpe.
* a0 = (mag·C) >>> 8 and a1 = (mag·S) >>> 8, signed 13 bits.
* llr0 = clamp((a0·G + 2^15) >>> 16, −127, 127), llr1 likewise from a1. A positive LLR
  means the bit is 0, and the sign of a nonzero LLR always agrees with dec.

SNR scale
~~~~~~~~~

The scale G follows the running amplitude μ and mean absolute deviation ν of the
soft values, so that in equilibrium llr = llr_target·a·μ/ν² with μ and ν in units of
1/16. For Gaussian noise this is the log-likelihood ratio scaled by
llr_target·π/64. Valid beats are counted from reset in blocks of 16. Block j
contributes 64·LANES values \|a0\| and \|a1\| over both polarizations.

* SA_j = Σ\|a\| and SE_j = Σ\|16·\|a\| − μ\|, with μ the value in force for block j.
* mean_A = (SA_j·R + 2^(RS−5)) >> (RS−4) and mean_E = (SE_j·R + 2^(RS−1)) >> RS, both
  limited to 65,535, with RS = 16 + ⌈log2(64·LANES)⌉ and R = round(2^RS / (64·LANES)).

The first beat of block j+2 applies the update of block j, from μ, ν and G in force
before it:

* μ' = μ + ((mean_A − μ) >>> snr_shift), ν' = ν + ((mean_E − ν) >>> snr_shift). The
  differences are signed and the shifts are arithmetic, so a falling value steps down
  by the floor of the scaled difference (a difference of −3 with snr_shift 1 gives −2).
* P = G·ν² and Q = μ·llr_target·2^16. With s = max(1, G >> snr_shift), G' = min(65535,
  G + s) if P < Q, G' = max(1, G − s) if P > Q, and G' = G if they are equal.

The new values apply to that beat and every later beat. Reset values are μ = 0,
ν = 0 and G = 4096.

Latency
~~~~~~~

The feedback of a beat leaves 3 clocks after the beat arrives, on o_fb_valid with the
beat's tag. The stream output leaves 5 clocks after it arrives. Bubbles pass through
both outputs. i_rst_n clears the predecessor, the quadrant carry, the block count and
the scale state, and both valid outputs are low during reset.
