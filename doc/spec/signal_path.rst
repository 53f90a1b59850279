Signal path
-----------

Every qubit's result comes from one window of decimated samples. The window is cut from the aligned
sample stream of its feedline, mixed down by the qubit's own NCO, summed four samples at a time, weighted
by the qubit's kernel and integrated, and then classified. This section gives every number the
reference model needs to reproduce the path bit for bit. There are exactly two rounding points, the
decimation to 18 bits and the final shift of the integrator. Everything between them is exact.

The LO values of the table and its correction are part of this definition. The accuracy limit of the
specification (I and Q within 1 LSB) is therefore taken against a double-precision model that uses the
same LO values and rounds only at the two stated points. An ideal sine and cosine would differ from the
16-bit LO by up to half an LSB of the LO, which a window at full scale and a small shift magnifies far
beyond 1 LSB of the result.

Sample word and alignment
~~~~~~~~~~~~~~~~~~~~~~~~~

Each feedline delivers one word of four signed 12-bit samples per cycle on ``adc_data_i[f]``. Sample k
(k = 0 to 3) sits in bits ``[12k+11:12k]`` and sample 0 is the earliest in time. ``adc_overrange_i[f][k]``
flags sample k and ``adc_valid_i[f]`` qualifies the whole word. The cycle in which a word is on these
pins is its port cycle.

Software sets a rotation r (0 to 3) per feedline, which delays the sample stream by r samples so that a
word boundary of the converter can be moved to where the design expects it. Aligned word n takes the last
r samples of raw word n - 1 followed by the first 4 - r samples of raw word n:

.. code-block:: text

   aligned[n][k] = raw[n-1][4 - r + k]     for k < r
   aligned[n][k] = raw[n][k - r]           for k >= r

With r = 0 the aligned word is the raw word. Aligned word n belongs to the port cycle of raw word n. Its
ADC fault is the OR of the overrange flags of the four samples it uses, of ``!adc_valid_i`` of raw word n,
and, when r is not 0, of ``!adc_valid_i`` of raw word n - 1. After reset the word before the first one
counts as not valid.

Windows
~~~~~~~

A window request for a qubit in cycle R opens a window whose first word is the aligned word of port cycle
R + WINDOW_LEAD (4 cycles). A window of length W (4 to 1,024) covers W consecutive port cycles, so its
last word E0 is at port cycle R + 4 + W - 1. Sample n of the window (n = 0 to W - 1) is the decimated
sample of its n-th word. The sample's ADC fault is that word's fault, and the window's ADC fault is the OR
over all its samples, so overrange on the last sample reaches the result. A qubit has one window at a
time, and the next window may start at port cycle E0 + 1. The windows of different qubits on a feedline
overlap freely.

NCO
~~~

Each qubit has a 32-bit phase accumulator with a frequency word F and a phase offset P (both from the
qubit's active configuration). The phase of ADC sample k of window sample n is

.. code-block:: text

   theta(n, k) = (P + (4n + k) * F) mod 2**32

so the phase restarts at P with every window and the model and the hardware agree on every sample.

The sine is read from a 256-entry quarter-wave table of positive 16-bit amplitudes, built with a half-step
offset so that the four quadrants are mirror images:

.. code-block:: text

   T[j] = floor(32767 * sin(2*pi*(j + 0.5) / 1024) + 0.5)      j = 0 .. 255

The top ten phase bits p = theta[31:22] select a quadrant u = p[9:8] and an index j = p[7:0]:

============ ==================
quadrant u   S(p)
============ ==================
0            T[j]
1            T[255 - j]
2            -T[j]
3            -T[255 - j]
============ ==================

The cosine is C(p) = S((p + 256) mod 1024). S and C are the values at the centre of the table step, so the
phase left over is (f - 0.5) steps, where f = theta[21:0] / 2**22. The next eight phase bits give it as a
signed number d = theta[21:14] - 128 (range -128 to 127, units of 1/256 step). A first-order correction
then uses the other quadrature as the derivative:

.. code-block:: text

   e      = floor((d * 25736 + 256) / 512)             (25736 = round(2*pi * 4096))
   lo_sin = sat16(S(p) + floor((C(p) * e + 2**20) / 2**21))
   lo_cos = sat16(C(p) - floor((S(p) * e + 2**20) / 2**21))

Here floor is the floor of the exact quotient (an arithmetic right shift), and sat16 clamps to -32767 to
32767. The correction is at most about 100 LSB. Phase bits 13 to 0 are not used.

Mixer and decimation
~~~~~~~~~~~~~~~~~~~~

With x_k the aligned samples of one word and lo_cos_k, lo_sin_k the LO values of their phases, the
decimated sample is

.. code-block:: text

   i_sum = sum_k  x_k * lo_cos_k
   q_sum = sum_k -x_k * lo_sin_k
   I18   = floor((i_sum + 2**10) / 2**11)
   Q18   = floor((q_sum + 2**10) / 2**11)

The sums are exact (at most 4 * 2048 * 32767 in magnitude), and the rounding is half up. I18 and Q18 always
fit 18 signed bits, so no saturation is needed.

Integrator
~~~~~~~~~~

Each qubit has a kernel of 1,024 complex weights. Weight n holds w_I in bits 15:0 and w_Q in bits 31:16,
both signed. Window sample n (I18 + j Q18) is multiplied by weight n and accumulated exactly:

.. code-block:: text

   acc_I = sum_n  I18[n] * w_I[n] - Q18[n] * w_Q[n]
   acc_Q = sum_n  I18[n] * w_Q[n] + Q18[n] * w_I[n]

The accumulators are 48 bits wide and can't overflow (1,024 products of at most 2**34). At the end of the
window each is rounded by the qubit's shift s (0 to 47, larger values act as 47) half up and saturated to
32 bits:

.. code-block:: text

   I = sat32(floor((acc_I + h) / 2**s))      h = 2**(s-1) for s > 0, else 0

sat32 clamps to -2**31 to 2**31 - 1. The result carries I, Q, the window's ADC fault, the window's length
(the index of its last sample plus one) and the window's measurement tag.

Discriminator
~~~~~~~~~~~~~

Each qubit has three boundaries with signed 16-bit coefficients a_k, b_k, c_k and one threshold shift t
(0 to 31). The threshold shift comes from the qubit's active set. The coefficients come from the centroid
tracker, which holds the host's coefficients of the active set from the cycle after each copy and the
qubit's tracked set once one is applied (see Centroid tracking). Boundary k votes

.. code-block:: text

   v_k = (a_k * I + b_k * Q >= c_k * 2**t)

in exact integer arithmetic. Boundary 0 decides ground against excited (set means excited wins), boundary 1
excited against leakage (set means leakage wins) and boundary 2 ground against leakage (set means leakage
wins). The decision follows from the three pairwise votes:

========== ========== ========== ============
v0         v1         v2         state
========== ========== ========== ============
0          any        0          ground
1          0          any        excited
any        1          1          leakage
1          1          0          ambiguous
0          0          1          ambiguous
========== ========== ========== ============

The two ambiguous rows are the cyclic votes. States are encoded ground 0, excited 1, leakage 2 and
ambiguous 3.

Result timing
~~~~~~~~~~~~~

All depths are fixed, so a window's result moves through the path on an exact schedule. With E0 the port
cycle of a window's last word:

=============================== ==================
point                           cycle
=============================== ==================
aligned word and tags           port cycle + 2
decimated sample                port cycle + 6
integrator result (I, Q)        E0 + 11
discriminator result            E0 + 16
result at the feedback network  E0 + 19 (RESULT_LATENCY)
=============================== ==================

A group halt clears every tag and valid of its qubits along this path in one cycle, so a window in flight
gives no result at all.
