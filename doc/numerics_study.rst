Numerics study
==============

The word lengths of the MMSE path are checked by running the bit-true reference model against float64 MMSE on the same vectors.
No RTL takes part, so the study tells whether the formats in the unit sections can meet the accuracy targets at all.
The same targets are measured on the RTL by the top-level accuracy test.

Method
------

Every point is one 8x8 packet of 250 subcarriers and 8 symbols, so 2,000 vectors, generated on a fixed seed named after the point.

* Channels are i.i.d. Rayleigh with unit-power entries, or Kronecker correlated with R_ij = rho^\|i-j\| and rho = 0.7 on both sides.
* The SNR is the average received SNR per antenna, streams x E\|h\|^2 / sigma^2.
* Streams 0 to 7 use QPSK, 16-QAM, 64-QAM, 256-QAM, 1024-QAM, QPSK, 64-QAM and 1024-QAM.
* One scale per packet puts the largest I or Q component of H and y at 0.9 of full scale, and the noise variances are scaled by its square.
* The LLR scale is 1.0 (16 in U4.4).

The bit-true model takes the port integers through ingest, the Gram array, the inverter, the linear detector and the demapper.
The float64 reference whitens with the same quantized noise variances and solves the MMSE problem with lambda = sigma_min^2 on the same quantized H and y.
Both sides are then scored on the transmitted symbols:

* The SINR of a stream is E\|x\|^2 / E\|x_hat - x\|^2 over the 2,000 unbiased estimates, and the deviation is the bit-true SINR minus the float64 SINR in dB.
* A bit counts as confident when the float64 max-log LLR has a magnitude above 2, and it agrees when the 8-bit LLR has the same sign. An LLR of zero counts as a disagreement.

Results
-------

The targets are a deviation within 0.3 dB on every stream and at least 99.9 % agreement on confident bits.
Every point meets both with a wide margin.
The figures come from ``python3 dv/model/study.py``, and ``make test`` (``dv/model/test_wordlength.py``) asserts the targets at every point.

.. list-table::
   :header-rows: 1

   * - channel
     - SNR (dB)
     - float64 SINR, mean over streams (dB)
     - largest stream deviation (dB)
     - confident bits
     - agreement
   * - i.i.d.
     - 10
     - 3.89
     - +0.000
     - 20,677
     - 100.000 %
   * - i.i.d.
     - 15
     - 6.89
     - +0.000
     - 31,226
     - 100.000 %
   * - i.i.d.
     - 20
     - 9.69
     - +0.000
     - 42,889
     - 100.000 %
   * - i.i.d.
     - 25
     - 12.60
     - +0.000
     - 56,143
     - 100.000 %
   * - i.i.d.
     - 30
     - 16.29
     - +0.002
     - 69,652
     - 100.000 %
   * - i.i.d.
     - 35
     - 19.67
     - +0.001
     - 81,118
     - 100.000 %
   * - rho 0.7
     - 10
     - 0.43
     - +0.000
     - 10,993
     - 100.000 %
   * - rho 0.7
     - 15
     - 2.86
     - -0.000
     - 17,019
     - 100.000 %
   * - rho 0.7
     - 20
     - 5.41
     - -0.000
     - 24,907
     - 100.000 %
   * - rho 0.7
     - 25
     - 8.22
     - -0.001
     - 35,507
     - 100.000 %
   * - rho 0.7
     - 30
     - 10.68
     - -0.006
     - 45,645
     - 100.000 %
   * - rho 0.7
     - 35
     - 13.92
     - +0.008
     - 60,471
     - 100.000 %

The mean SINR is low next to the SNR because the error power of a stream is averaged over all subcarriers, so the weakest channel realizations dominate it.

Stress points
-------------

Four more points at 35 dB exercise whitening and the block exponent, outside the channels that the targets name.
A noise spread of 10 dB raises each antenna's variance by a uniform draw of 0 to 10 dB, with the SNR taken on the quietest possible antenna.
Subcarrier gains of 1, 0.2 and 0.01 scale the channel of every third subcarrier and leave the noise alone, so those subcarriers peak near that fraction of full scale and sit 14 dB and 40 dB lower in SNR.
The same test file asserts the same targets on them.

.. list-table::
   :header-rows: 1

   * - channel
     - float64 SINR, mean over streams (dB)
     - largest stream deviation (dB)
     - confident bits
     - agreement
   * - i.i.d., noise spread 10 dB
     - 15.48
     - +0.079
     - 68,688
     - 100.000 %
   * - rho 0.7, noise spread 10 dB
     - 10.69
     - -0.051
     - 47,465
     - 100.000 %
   * - i.i.d., gains 1, 0.2, 0.01
     - -1.74
     - +0.000
     - 42,997
     - 100.000 %
   * - rho 0.7, gains 1, 0.2, 0.01
     - -3.65
     - +0.038
     - 29,874
     - 100.000 %

Inverse residual
----------------

The LDL^H core must return an inverse with max \|A A^-1 - I\| below 2^-16 times the condition number of A, and below 1e-3 on the study's 4x4 blocks. The core's own note states a tighter bound, 2^-20 times the condition number, which its unit test checks.
We rebuild both core requests (A and the Schur complement E) and their responses in float64 for the 250 subcarriers of every study point.
The whole 8x8 inverse P^-1 = [F, -Y^H; -Y, E^-1], rebuilt from the bit-true blocks, must keep max \|P P^-1 - I\| below 2^-16 times cond(P).

.. list-table::
   :header-rows: 1

   * - channel
     - largest core residual
     - core residual over 2^-16 cond(A)
     - largest P residual
     - P residual over 2^-16 cond(P)
     - largest cond(P)
   * - i.i.d., 10 to 35 dB
     - 2.4e-4 (35 dB)
     - 0.022
     - 8.3e-4 (35 dB)
     - 0.023
     - 7,615
   * - rho 0.7, 10 to 35 dB
     - 2.3e-4 (35 dB)
     - 0.016
     - 1.8e-2 (35 dB)
     - 0.287
     - 23,833

The core stays two orders of magnitude inside its bound.
The 8x8 residual is larger on the correlated channel, also relative to cond(P), but the SINR deviation at the same points stays below 0.01 dB.

Stored SINR and bias
--------------------

The ``sinr`` and ``bias`` fields scale the LLRs and the estimates of a whole subcarrier, so we also compare them with the float64 SINR_k and 1 / mu_k of every subcarrier.
There is no target for them, and the figures are the largest relative errors over the 250 channels of each point (one symbol per packet, so the port scale differs slightly from the tables above).

.. list-table::
   :header-rows: 1

   * - channel
     - SNR (dB)
     - SINR field
     - bias field
   * - i.i.d.
     - 10, 15, 20
     - 9.4e-5
     - 6.8e-5
   * - i.i.d.
     - 25, 30, 35
     - 8.4e-4
     - 2.6e-4
   * - rho 0.7
     - 10, 15, 20
     - 1.7e-3
     - 6.0e-4
   * - rho 0.7
     - 25
     - 1.9e-3
     - 4.7e-4
   * - rho 0.7
     - 30
     - 2.1e-2
     - 4.4e-3
   * - rho 0.7
     - 35
     - 1.4e-2
     - 3.8e-3

The error grows on the correlated channel at high SNR, where cond(P) passes 10,000.
In the worst subcarrier of the 30 dB point the Schur complement E carries a relative error of 1.6e-4, and cond(E) near 300 turns it into 1.6 % on the diagonal of E^-1.
A SINR field 2 % off shifts the LLRs of that subcarrier by 0.1 dB and leaves their signs alone, which is why the agreement above is unaffected.

Notes
-----

* The demapper's grid value Z carries 10 fraction bits of a grid step, which is coarser than the Q4.14 estimate for QPSK and 16-QAM. At a post-detection SINR near 39 dB one step of Z moves a QPSK LLR by about 15, so bits of that SINR close to a decision boundary can round to zero. No study point reaches that case.
* With the LLR scale at 1.0 many low-confidence bits round to zero, so uncoded hard-decision BER of the 8-bit LLRs is slightly worse than that of float64 max-log. Confident bits are not affected.

Ill-conditioning threshold
--------------------------

The reset value of ``ILL_SHIFT`` was chosen on the bit-true model with ``dv/model/test_ill_flag.py`` (``make test``), and ``python3 dv/model/ill_study.py`` prints the same counts for every ``ILL_SHIFT`` from 0 to 7.
Both run preprocessing only, so they count the flag that the records carry.
We take the smallest value that flags every subcarrier of the corner channels below, and the test fails if the reset value is not that value.
The test also compares the flags of the grid with float64 1 / (lambda [P^-1]_kk) on the model's Gram matrix, and they agree on every subcarrier where that is not within 0.1 % of 2^ILL_SHIFT.

Each corner is 32 subcarriers of an i.i.d. channel with the columns changed as named, sent once with the noise beat at zero (ingest raises it to its floor) and once at 60 dB.

.. list-table::
   :header-rows: 1

   * - channel
     - antennas x streams
     - mode
     - ILL_SHIFT 1
     - ILL_SHIFT 2 (reset)
     - ILL_SHIFT 3
   * - h1 = h0
     - 8x8
     - MMSE
     - 20, 24
     - 32, 32
     - 32, 32
   * - h1 = h0
     - 4x4
     - MMSE
     - 20, 14
     - 32, 32
     - 32, 32
   * - h1 = h0
     - 4x4
     - DRSD
     - 32, 32
     - 32, 32
     - 32, 32
   * - h4 to h7 equal to h0 to h3
     - 8x8
     - MMSE
     - 32, 32
     - 32, 32
     - 32, 32
   * - h3 = h0 + h1 - h2
     - 4x4
     - DRSD
     - 32, 32
     - 32, 32
     - 32, 32
   * - h3 = h0 + h1 - h2, measured only
     - 8x4
     - MMSE
     - 1, 2
     - 19, 20
     - 32, 32
   * - h3 = h0 + h1 - h2, measured only
     - 4x4
     - MMSE
     - 1, 1
     - 18, 20
     - 32, 32

Two equal columns drive 1 + SINR of both streams toward 2 from below as sigma^2 goes to zero, and the rounding of the inverse leaves 8 to 18 of 32 above 2, so ``ILL_SHIFT`` 1 misses them.
A dependency spread evenly over four streams drives 1 + SINR of each toward 4 from below, which puts it on the threshold of ``ILL_SHIFT`` 2, and an MMSE packet flags only 18 to 20 of its 32 subcarriers.
In DRSD mode the DRSD floor flags this channel on every subcarrier.
``ILL_SHIFT`` 3 would flag it in MMSE mode too, at the cost of a third more flagged subcarriers on the accuracy grid below.

The grid is the accuracy grid's kind of channel (Method above) at 8x8 in the large build and at 4x4 in the small build, 250 subcarriers per point on seeds of its own, in MMSE mode.

.. list-table::
   :header-rows: 1

   * - streams
     - channel
     - SNR (dB)
     - ILL_SHIFT 1
     - ILL_SHIFT 2 (reset)
     - ILL_SHIFT 3
   * - 8x8
     - iid
     - 10
     - 49
     - 250
     - 250
   * - 8x8
     - iid
     - 15
     - 6
     - 183
     - 249
   * - 8x8
     - iid
     - 20
     - 1
     - 75
     - 180
   * - 8x8
     - iid
     - 25
     - 0
     - 22
     - 80
   * - 8x8
     - iid
     - 30
     - 0
     - 11
     - 28
   * - 8x8
     - iid
     - 35
     - 0
     - 1
     - 8
   * - 8x8
     - rho 0.7
     - 10
     - 244
     - 250
     - 250
   * - 8x8
     - rho 0.7
     - 15
     - 87
     - 250
     - 250
   * - 8x8
     - rho 0.7
     - 20
     - 12
     - 236
     - 250
   * - 8x8
     - rho 0.7
     - 25
     - 2
     - 126
     - 236
   * - 8x8
     - rho 0.7
     - 30
     - 0
     - 39
     - 139
   * - 8x8
     - rho 0.7
     - 35
     - 0
     - 6
     - 49
   * - 4x4
     - iid
     - 10
     - 57
     - 225
     - 250
   * - 4x4
     - iid
     - 15
     - 21
     - 111
     - 210
   * - 4x4
     - iid
     - 20
     - 3
     - 49
     - 96
   * - 4x4
     - iid
     - 25
     - 3
     - 15
     - 34
   * - 4x4
     - iid
     - 30
     - 0
     - 5
     - 12
   * - 4x4
     - iid
     - 35
     - 0
     - 1
     - 2
   * - 4x4
     - rho 0.7
     - 10
     - 208
     - 250
     - 250
   * - 4x4
     - rho 0.7
     - 15
     - 80
     - 238
     - 250
   * - 4x4
     - rho 0.7
     - 20
     - 16
     - 155
     - 235
   * - 4x4
     - rho 0.7
     - 25
     - 5
     - 71
     - 159
   * - 4x4
     - rho 0.7
     - 30
     - 3
     - 16
     - 53
   * - 4x4
     - rho 0.7
     - 35
     - 3
     - 7
     - 20
   * - all 24 points
     -
     -
     - 800 of 6,000
     - 2,592 of 6,000
     - 3,540 of 6,000

The flag marks a stream at or below 4.8 dB of unbiased SINR at the reset value.
At 35 dB it marks 1 to 7 of 250 subcarriers.
At 10 to 20 dB many streams of these loads are that weak, because the SNR is per antenna and shared by all streams, and most subcarriers are flagged whatever the value.
No value flags both corners above and few subcarriers of the low-SNR points, and we keep the corners.

DRSD
----

The DRSD word lengths are checked like those of the MMSE path.
The bit-true model (``gmd_model.drsd``) runs from the port integers through preprocessing and detection, and its 8-bit LLRs are compared with two float64 references on the same quantized H and y:

* float64 DRSD, the same algorithm with the same floor rule, candidate rule and slicing rule, without any quantization,
* exhaustive float64 max-log (8.8) over all transmit vectors, which shows what the SIC and the 64-QAM cut set cost.

The tables come from ``cd dv/model && python3 -m gmd_model.drsd_study``.
``make test`` (``dv/model/test_drsd_wordlength.py``) asserts the targets on smaller packets, and ``dv/model/test_drsd.py`` checks the invariant of the exhaustive hard detector on random channels of 1 to 4 streams and every DRSD constellation.

Setup
~~~~~

* Every point is one packet of 40 subcarriers and 5 symbols (200 vectors) in the small build, with as many antennas as streams and the same constellation on every stream.
* Channels, SNR and port scaling are those of the MMSE study. The LLR scale is 1.0 and ``COUNTER_HYP`` is set.
* The float64 side whitens with the quantized noise variances, scales by 2^e of the subcarrier and uses lambda = max(4^e sigma_min^2, REG_FLOOR), lambda_D by the floor rule and the V-BLAST order of its own P^-1.
* Exhaustive max-log is evaluated on ``||y_n - H_n x||^2 / lambda_D``, so the floor does not count against DRSD there. At 4 streams of 64-QAM it covers only the first 4 subcarriers of each point (20 vectors), because it searches 16.7 million vectors each.

Two LLRs agree in sign when the record's 8-bit LLR and the float64 LLR quantized to the record's scale, sat(round(ls x L)), have the same sign, with zero counted as a sign of its own.
So a float LLR that rounds to zero must give a zero record LLR, and the reverse.

Sign agreement
~~~~~~~~~~~~~~

The target is at least 99.5 % agreement with float64 DRSD where the candidate set holds all M points (QPSK and 16-QAM).
Every point of the six SNRs (10 to 35 dB) meets it, the worst with 99.91 %.
The 64-QAM cut set has no target, and its worst point agrees on 99.81 %.

.. list-table::
   :header-rows: 1

   * - channel
     - QAM
     - streams
     - worst point
     - all points
     - bit-true vs max-log
     - float64 DRSD vs max-log
     - bits
     - flagged subcarriers
   * - i.i.d.
     - QPSK
     - 2
     - 100.00 %
     - 100.00 %
     - 100.00 %
     - 100.00 %
     - 4,800
     - 42 of 240
   * - i.i.d.
     - QPSK
     - 3
     - 100.00 %
     - 100.00 %
     - 99.99 %
     - 99.99 %
     - 7,200
     - 58 of 240
   * - i.i.d.
     - QPSK
     - 4
     - 100.00 %
     - 100.00 %
     - 99.98 %
     - 99.98 %
     - 9,600
     - 70 of 240
   * - rho 0.7
     - QPSK
     - 2
     - 100.00 %
     - 100.00 %
     - 100.00 %
     - 100.00 %
     - 4,800
     - 76 of 240
   * - rho 0.7
     - QPSK
     - 3
     - 100.00 %
     - 100.00 %
     - 99.75 %
     - 99.75 %
     - 7,200
     - 110 of 240
   * - rho 0.7
     - QPSK
     - 4
     - 100.00 %
     - 100.00 %
     - 99.36 %
     - 99.36 %
     - 9,600
     - 115 of 240
   * - i.i.d.
     - 16-QAM
     - 2
     - 100.00 %
     - 100.00 %
     - 100.00 %
     - 100.00 %
     - 9,600
     - 36 of 240
   * - i.i.d.
     - 16-QAM
     - 3
     - 100.00 %
     - 100.00 %
     - 99.56 %
     - 99.56 %
     - 14,400
     - 60 of 240
   * - i.i.d.
     - 16-QAM
     - 4
     - 100.00 %
     - 100.00 %
     - 99.06 %
     - 99.06 %
     - 19,200
     - 60 of 240
   * - rho 0.7
     - 16-QAM
     - 2
     - 100.00 %
     - 100.00 %
     - 100.00 %
     - 100.00 %
     - 9,600
     - 73 of 240
   * - rho 0.7
     - 16-QAM
     - 3
     - 100.00 %
     - 100.00 %
     - 97.90 %
     - 97.90 %
     - 14,400
     - 104 of 240
   * - rho 0.7
     - 16-QAM
     - 4
     - 99.91 % (20 dB)
     - 99.98 %
     - 94.61 %
     - 94.59 %
     - 19,200
     - 121 of 240
   * - i.i.d.
     - 64-QAM
     - 2
     - 100.00 %
     - 100.00 %
     - 99.59 %
     - 99.59 %
     - 14,400
     - 35 of 240
   * - i.i.d.
     - 64-QAM
     - 3
     - 99.83 % (20 dB)
     - 99.96 %
     - 98.34 %
     - 98.38 %
     - 21,600
     - 57 of 240
   * - i.i.d.
     - 64-QAM
     - 4
     - 99.92 % (20 dB)
     - 99.98 %
     - 95.80 %
     - 95.80 %
     - 28,800
     - 61 of 240
   * - rho 0.7
     - 64-QAM
     - 2
     - 99.88 % (25 dB)
     - 99.94 %
     - 98.16 %
     - 98.22 %
     - 14,400
     - 70 of 240
   * - rho 0.7
     - 64-QAM
     - 3
     - 99.81 % (30 dB)
     - 99.92 %
     - 94.37 %
     - 94.39 %
     - 21,600
     - 105 of 240
   * - rho 0.7
     - 64-QAM
     - 4
     - 99.88 % (25 dB)
     - 99.92 %
     - 91.81 %
     - 91.88 %
     - 28,800
     - 120 of 240

The bit-true model and float64 DRSD differ from max-log by nearly the same amount, so the gap to max-log comes from the SIC and the cut set and not from the word lengths.
lambda_D stayed equal to lambda on every subcarrier of these points.

Many subcarriers are flagged at low SNR.
A rotation's last pivot is 1 / [P^-1]_rr, so DRSD flags a subcarrier as soon as one stream's unbiased SINR is below 2^ILL_SHIFT - 1 (3 at the reset value).
The flagged subcarriers are included in the agreement figures.

Formats
~~~~~~~

We measure each format by making it ideal in a float64 copy of the detection arithmetic (``emulate`` in ``gmd_model/drsd_study.py``), one format at a time, while the others keep the formats of the DRSD section.
With every format as specified, the copy reproduces the bit-true LLRs on every bit of the table.
Each entry gives the sign agreement with float64 DRSD, then the share of LLRs within one step of the quantized float64 LLR.
The two stored entries take their values from the float64 channel instead of the state words.

.. list-table::
   :header-rows: 1

   * - format made ideal
     - rho 0.7, 20 dB, 4 x 16-QAM
     - rho 0.7, 35 dB, 4 x 16-QAM
     - rho 0.7, 35 dB, 4 x 64-QAM
     - i.i.d., 35 dB, 4 x 64-QAM
     - one antenna, others 1/8, 30 dB
     - one antenna, others 1/16, 35 dB
   * - none (bit-true)
     - 100.00 / 99.90 %
     - 100.00 / 100.00 %
     - 100.00 / 99.79 %
     - 100.00 / 100.00 %
     - 99.77 / 95.48 %
     - 98.70 / 87.21 %
   * - b, z
     - 100.00 / 99.90 %
     - 100.00 / 100.00 %
     - 100.00 / 99.76 %
     - 100.00 / 100.00 %
     - 99.77 / 95.48 %
     - 98.67 / 87.27 %
   * - r_ij, g_i, rho_ij, s_i and the constants K_c, Q_c
     - 100.00 / 99.90 %
     - 100.00 / 100.00 %
     - 100.00 / 99.83 %
     - 100.00 / 100.00 %
     - 99.77 / 95.74 %
     - 98.76 / 87.01 %
   * - e_i
     - 100.00 / 99.90 %
     - 100.00 / 100.00 %
     - 100.00 / 99.79 %
     - 100.00 / 100.00 %
     - 99.77 / 95.48 %
     - 98.70 / 87.21 %
   * - mu_i
     - 100.00 / 99.90 %
     - 100.00 / 100.00 %
     - 100.00 / 99.79 %
     - 100.00 / 100.00 %
     - 99.77 / 95.51 %
     - 98.70 / 87.21 %
   * - D (rounding of e_i squared)
     - 100.00 / 99.90 %
     - 100.00 / 100.00 %
     - 100.00 / 99.79 %
     - 100.00 / 100.00 %
     - 99.77 / 95.48 %
     - 98.70 / 87.24 %
   * - stored rows of H_n^H W
     - 100.00 / 99.90 %
     - 100.00 / 100.00 %
     - 100.00 / 99.79 %
     - 100.00 / 100.00 %
     - 99.77 / 95.48 %
     - 98.70 / 87.21 %
   * - stored R, 1 / r_ii and 1 / lambda_D
     - 100.00 / 100.00 %
     - 100.00 / 100.00 %
     - 100.00 / 99.90 %
     - 100.00 / 100.00 %
     - 100.00 / 99.77 %
     - 99.97 / 98.40 %
   * - all
     - 100.00 / 100.00 %
     - 100.00 / 100.00 %
     - 100.00 / 100.00 %
     - 100.00 / 100.00 %
     - 100.00 / 100.00 %
     - 100.00 / 100.00 %

No format of the detection datapath changes a sign on the study channels, and widening any one of them moves the LLRs by less than the stored factor does.
The stored factor is the limit.
Its 16-bit mantissas share one exponent per rotation, so a layer whose r_ii is far below the rotation's largest entry keeps few significant bits.
The one-antenna corners, where one antenna carries most of P, show this most.

DRSD floor
~~~~~~~~~~

We vary DRSD_FLOOR_SHIFT from 12 to 20 on four packets at 35 dB (i.i.d. and rho 0.7, 4 streams of 16-QAM and 3 streams of 64-QAM, 160 subcarriers) and on the DR-16 channel.
The DR-16 channel has 2 streams of 16-QAM on 2 antennas, h1 = h0 + delta with delta orthogonal to h0, \|\|delta\|\|^2 = 10 lambda, \|\|h0\|\|^2 = 1, no noise and ``REG_FLOOR`` at its reset value.
Both streams send the +1 level on I, and we run the Q levels -3, -1, +1 and +3 (four subcarriers of 8 bits).
A wrong sign is one against float64 max-log on lambda with a magnitude above 2.

.. list-table::
   :header-rows: 1

   * - DRSD_FLOOR_SHIFT
     - lambda_D > lambda
     - flagged
     - agreement with float64 DRSD
     - DR-16 subcarriers flagged
     - DR-16 wrong signs
   * - 12
     - 93 of 160
     - 0 of 160
     - 100.00 %
     - 4 of 4
     - 0
   * - 13
     - 15 of 160
     - 0 of 160
     - 100.00 %
     - 4 of 4
     - 0
   * - 14 to 17
     - 0 of 160
     - 0 of 160
     - 100.00 %
     - 4 of 4
     - 0
   * - 18 to 20
     - 0 of 160
     - 0 of 160
     - 100.00 %
     - 0 of 4
     - 12

At 18 and above the DR-16 channel is not flagged and 12 of its 32 LLRs take the wrong sign.
At 16 its subcarrier is flagged (lambda_D is 16 lambda), and its LLRs are zero or of the right sign.
From 13 down the floor starts to raise lambda on ordinary 35 dB subcarriers.
The value 16 of the DRSD section lies inside the range 14 to 17, where both conditions hold.

Corner channels
~~~~~~~~~~~~~~~

The corners use 16-QAM on every stream and 4 streams.
The one-antenna channels raise antenna 0 of 8 by a factor of 8 and scale the others down, and the first of them is the MMSE corner.
Duplicated columns and rank 3 of 4 are sent with a zero noise beat, so sigma^2 sits at its floor.
Wrong signs are counted on unflagged subcarriers against float64 DRSD, where its LLR has a magnitude above 2.

.. list-table::
   :header-rows: 1

   * - channel
     - flagged
     - agreement with float64 DRSD
     - confident bits on unflagged subcarriers
     - wrong signs
   * - one antenna, others 1/64, 30 dB
     - 32 of 32
     - 69.34 %
     - 0
     - 0
   * - one antenna, others 1/8, 30 dB
     - 0 of 32
     - 99.77 %
     - 3,072
     - 7
   * - one antenna, others 1/16, 35 dB
     - 0 of 32
     - 98.70 %
     - 3,072
     - 40
   * - duplicated columns, noise at zero
     - 32 of 32
     - 75.23 %
     - 0
     - 0
   * - rank 3 of 4, noise at zero
     - 32 of 32
     - 72.14 %
     - 0
     - 0

The ill-conditioned corners are flagged on every subcarrier, and their low agreement is on flagged LLRs only.
The two milder one-antenna channels are not flagged, and there the stored factor (see Formats) gives 7 and 40 confident LLRs of the wrong sign.
Raising the floor does not help: with DRSD_FLOOR_SHIFT at 14 the 1/16 channel still has 9 of them, and only 13 removes them by flagging 31 of its 32 subcarriers (the study prints this sweep after the table).
``test_corner_has_no_confident_wrong_sign_unflagged`` keeps both channels as known failures.

Slicing and BER
~~~~~~~~~~~~~~~

The hard layers can slice the unbiased estimate (the rule of the DRSD section) or the biased one (s_i = g_i).
We count uncoded bit errors on rho 0.7 channels with 4 streams and 4 antennas, 100 subcarriers and 20 symbols per point, for float64 DRSD with each rule, for the bit-true DRSD and for the bit-true MMSE path slicing its unbiased estimates.
A record LLR of zero decides for bit 0, so the bit-true DRSD runs at the largest LLR scale (255, 15.94) to keep such LLRs rare.

.. list-table::
   :header-rows: 1

   * - QAM
     - SNR (dB)
     - bits
     - DRSD bit-true
     - DRSD float64, unbiased
     - DRSD float64, biased
     - DRSD float64, unbiased, all 64 candidates
     - MMSE bit-true
   * - 16-QAM
     - 15
     - 32,000
     - 5,900
     - 5,902
     - 6,103
     -
     - 6,157
   * - 16-QAM
     - 20
     - 32,000
     - 2,144
     - 2,139
     - 2,230
     -
     - 3,981
   * - 16-QAM
     - 25
     - 32,000
     - 297
     - 292
     - 315
     -
     - 2,277
   * - 64-QAM
     - 20
     - 48,000
     - 10,486
     - 10,462
     - 10,636
     - 10,470
     - 10,310
   * - 64-QAM
     - 25
     - 48,000
     - 5,749
     - 5,758
     - 5,820
     - 5,671
     - 7,176
   * - 64-QAM
     - 30
     - 48,000
     - 1,154
     - 1,145
     - 1,166
     - 996
     - 4,101

Unbiased slicing makes fewer errors than biased slicing at every point, so the rule of the DRSD section stays.
DRSD beats MMSE at every point but 64-QAM at 20 dB, where it makes 1.7 % more errors at a BER near 0.21.
Float64 DRSD with all 64 candidates is no better there, so the SIC's wrong hard decisions cause it and neither the cut set nor the word lengths.
``test_drsd_ber_not_worse_than_mmse`` asserts the comparison at 16-QAM 20 dB and 64-QAM 25 dB and keeps 64-QAM 20 dB as a known failure.
At 64-QAM the cut set costs 15 % more errors than all 64 candidates at 30 dB (1,145 against 996).
