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
