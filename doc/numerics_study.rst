Numerics study
==============

The word lengths of the MMSE path are checked by running the bit-true reference model against float64 MMSE on the same vectors.
No RTL takes part, so the study tells whether the formats in the unit sections can meet the accuracy targets at all.
The same targets are measured on the RTL by the top-level accuracy test.


Method
------

Every point is one packet of 250 subcarriers and 8 symbols, so 2,000 vectors, generated on a fixed seed named after the point.
Most points are 8x8 (eight streams on eight antennas, large build), and the accuracy grid is repeated at 4x4 on the small build.

* Channels are i.i.d. Rayleigh with unit-power entries, or Kronecker correlated with R_ij = rho^\|i-j\| and rho = 0.7 on both sides.
* The SNR is the average received SNR per antenna, streams x E\|h\|^2 / sigma^2.
* The eight streams use QPSK, 16-QAM, 64-QAM, 256-QAM, 1024-QAM, QPSK, 64-QAM and 1024-QAM, and the four streams of a 4x4 point QPSK, 64-QAM, 256-QAM and 1024-QAM.
* One scale per packet puts the largest I or Q component of H and y at 0.9 of full scale, and the noise variances are scaled by its square.
* The LLR scale is 1.0 (16 in U4.4).

The bit-true model takes the port integers through ingest, the Gram array, the inverter, the soft-symbol unit, the linear detector and the demapper, with the state layout of the Microarchitecture note (12-bit G, filtered noise and coupling terms).
A pass without priors runs the same datapath with zero priors, and its SINR is formed per vector from the filtered noise and the coupling terms.
The float64 reference whitens with the same quantized noise variances and solves the MMSE problem with lambda = sigma_min^2 on the same quantized H and y.
Both sides are then scored on the transmitted symbols:

* The SINR of a stream is E\|x\|^2 / E\|x_hat - x\|^2 over the 2,000 unbiased estimates, and the deviation is the bit-true SINR minus the float64 SINR in dB.
* A bit counts as confident when the float64 max-log LLR has a magnitude above 2 in natural units, and it agrees when the 8-bit LLR has the same sign. An LLR of zero counts as a disagreement.

Results
-------

The targets are a deviation within 0.3 dB on every stream and at least 99.9 % agreement on confident bits.
Every point meets both with a wide margin at both sizes.
The figures come from ``python3 dv/model/study.py plain``, and ``make test`` (``dv/model/test_wordlength.py``) asserts the targets at every point.

.. list-table::
   :header-rows: 1

   * - size
     - channel
     - SNR (dB)
     - float64 SINR, mean over streams (dB)
     - largest stream deviation (dB)
     - confident bits
     - agreement
   * - 8x8
     - i.i.d.
     - 10
     - 3.89
     - +0.000
     - 20,677
     - 100.000 %
   * - 8x8
     - i.i.d.
     - 15
     - 6.89
     - +0.001
     - 31,226
     - 100.000 %
   * - 8x8
     - i.i.d.
     - 20
     - 9.69
     - -0.001
     - 42,889
     - 100.000 %
   * - 8x8
     - i.i.d.
     - 25
     - 12.60
     - +0.003
     - 56,143
     - 100.000 %
   * - 8x8
     - i.i.d.
     - 30
     - 16.29
     - -0.004
     - 69,652
     - 100.000 %
   * - 8x8
     - i.i.d.
     - 35
     - 19.67
     - -0.015
     - 81,118
     - 100.000 %
   * - 8x8
     - rho 0.7
     - 10
     - 0.43
     - -0.000
     - 10,993
     - 100.000 %
   * - 8x8
     - rho 0.7
     - 15
     - 2.86
     - -0.001
     - 17,019
     - 100.000 %
   * - 8x8
     - rho 0.7
     - 20
     - 5.41
     - +0.001
     - 24,907
     - 100.000 %
   * - 8x8
     - rho 0.7
     - 25
     - 8.22
     - -0.002
     - 35,507
     - 100.000 %
   * - 8x8
     - rho 0.7
     - 30
     - 10.68
     - -0.009
     - 45,645
     - 100.000 %
   * - 8x8
     - rho 0.7
     - 35
     - 13.92
     - -0.012
     - 60,471
     - 100.000 %
   * - 4x4
     - i.i.d.
     - 10
     - 3.84
     - +0.000
     - 10,458
     - 100.000 %
   * - 4x4
     - i.i.d.
     - 15
     - 6.90
     - +0.001
     - 16,283
     - 100.000 %
   * - 4x4
     - i.i.d.
     - 20
     - 10.18
     - -0.002
     - 24,146
     - 100.000 %
   * - 4x4
     - i.i.d.
     - 25
     - 14.01
     - -0.002
     - 32,660
     - 100.000 %
   * - 4x4
     - i.i.d.
     - 30
     - 17.78
     - +0.005
     - 41,039
     - 100.000 %
   * - 4x4
     - i.i.d.
     - 35
     - 21.57
     - -0.014
     - 46,585
     - 100.000 %
   * - 4x4
     - rho 0.7
     - 10
     - 0.62
     - +0.000
     - 6,008
     - 100.000 %
   * - 4x4
     - rho 0.7
     - 15
     - 3.17
     - -0.000
     - 9,052
     - 100.000 %
   * - 4x4
     - rho 0.7
     - 20
     - 5.74
     - -0.001
     - 13,395
     - 100.000 %
   * - 4x4
     - rho 0.7
     - 25
     - 8.44
     - -0.002
     - 19,731
     - 100.000 %
   * - 4x4
     - rho 0.7
     - 30
     - 11.86
     - -0.004
     - 28,015
     - 100.000 %
   * - 4x4
     - rho 0.7
     - 35
     - 16.09
     - -0.011
     - 37,219
     - 100.000 %

The mean SINR is low next to the SNR because the error power of a stream is averaged over all subcarriers, so the weakest channel realizations dominate it.

Stress points
-------------

Four more 8x8 points at 35 dB exercise whitening and the block exponent, outside the channels that the targets name.
A noise spread of 10 dB raises each antenna's variance by a uniform draw of 0 to 10 dB, with the SNR taken on the quietest possible antenna.
Subcarrier gains of 1, 0.2 and 0.01 scale the channel of every third subcarrier and leave the noise alone, so those subcarriers peak near that fraction of full scale and sit 14 dB and 40 dB lower in SNR.
The same test file asserts the same targets on them, and the figures come from ``python3 dv/model/study.py stress``.

.. list-table::
   :header-rows: 1

   * - channel
     - float64 SINR, mean over streams (dB)
     - largest stream deviation (dB)
     - confident bits
     - agreement
   * - i.i.d., noise spread 10 dB
     - 15.48
     - +0.077
     - 68,688
     - 100.000 %
   * - rho 0.7, noise spread 10 dB
     - 10.69
     - -0.049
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
The 8x8 residual is larger on the correlated channel, also relative to cond(P), but the SINR deviation at the same points stays below 0.02 dB.
The figures come from ``python3 dv/model/study.py residual``.

Stored fields
-------------

The ``bias`` field scales the estimates of a whole subcarrier, and without priors the per-vector SINR is the same for every vector of a subcarrier, so we compare both with the float64 1 / mu_k and SINR_k of every subcarrier.
We also compare the N_k that the ``noise`` field holds (as N_k x 4^(b_e + 1), with b_e the exponent of ``bias``) with the float64 filtered noise N_k = sum over antennas of \|G_kr\|^2 sigma_r^2, and the coupling terms with lambda [P^-1]_kj in steps of their stored format, 2^(-10 - c_sh).
There is no target for them.
The figures are the largest relative errors (largest errors in steps for the coupling terms) over the 8 streams and 250 channels of each 8x8 point, with one symbol per packet, so the port scale differs slightly from the tables above.
They come from ``python3 dv/model/study.py fields``.

.. list-table::
   :header-rows: 1

   * - channel
     - SNR (dB)
     - SINR without priors
     - bias field
     - noise field
     - coupling terms (steps)
   * - i.i.d.
     - 10
     - 2.7e-03
     - 2.9e-05
     - 3.8e-05
     - 0.7
   * - i.i.d.
     - 15
     - 2.9e-03
     - 4.0e-05
     - 4.2e-05
     - 0.7
   * - i.i.d.
     - 20
     - 4.1e-03
     - 6.8e-05
     - 1.0e-04
     - 0.7
   * - i.i.d.
     - 25
     - 4.0e-03
     - 2.6e-04
     - 2.7e-04
     - 0.8
   * - i.i.d.
     - 30
     - 5.2e-03
     - 1.5e-04
     - 5.1e-04
     - 0.7
   * - i.i.d.
     - 35
     - 3.4e-03
     - 1.6e-04
     - 1.5e-03
     - 0.8
   * - rho 0.7
     - 10
     - 2.4e-03
     - 5.8e-05
     - 8.7e-05
     - 0.7
   * - rho 0.7
     - 15
     - 3.8e-03
     - 5.9e-04
     - 6.9e-04
     - 0.7
   * - rho 0.7
     - 20
     - 3.9e-03
     - 6.0e-04
     - 2.1e-03
     - 1.2
   * - rho 0.7
     - 25
     - 4.7e-03
     - 4.7e-04
     - 2.2e-03
     - 0.9
   * - rho 0.7
     - 30
     - 4.1e-02
     - 4.4e-03
     - 3.0e-02
     - 5.0
   * - rho 0.7
     - 35
     - 2.7e-02
     - 3.8e-03
     - 2.0e-02
     - 3.8

The errors of the SINR and the bias grow on the correlated channel at high SNR, where cond(P) passes 10,000.
In the worst subcarrier of the 30 dB point the Schur complement E carries a relative error of 1.6e-4, and cond(E) near 300 turns it into 1.6 % on the diagonal of E^-1.
A SINR 4 % off shifts the LLRs of that subcarrier by 0.2 dB and leaves their signs alone, which is why the agreement above is unaffected.
The coupling terms stay within 1.2 steps of float64 except at rho 0.7 and 30 dB or more, where the same inverse error reaches them.

The noise field is the noise that row k of the stored filter passes from the received vector, the sum over antennas of \|G_kr\|^2 X_r' with each antenna's floored variance X_r'.
It is taken from G's row before its 12-bit rounding, with the components rounded to 16 bits of magnitude (inverter section, "Coupling terms and filtered noise").
It is a sum of non-negative terms, so its error is the relative error of the row itself and does not depend on how much of mu_k (1 - mu_k) the interference takes.
It stays within 2.2e-3 at every point except rho 0.7 at 30 and 35 dB (3.0e-2 and 2.0e-2), where the row of G carries the inverse error above.

Without priors the SINR is mu_k^2 / (N_k + sum over j != k of \|c_kj\|^2), and the two stored terms no longer cancel against each other.
On the i.i.d. channel its error of up to 5.2e-3 (0.02 dB) comes almost entirely from the 10-bit coupling terms.
We checked this at 10 and 30 dB by replacing one stored term at a time with float64: with float64 N_k and the stored couplings the error is 2.7e-3 and 5.2e-3, and with the stored N_k and float64 couplings it is below 4e-4.
At rho 0.7 and 30 dB both terms and the bias contribute to its 4.1e-2 (0.17 dB).

``make test`` checks the noise field on its own in ``dv/model/test_inverter_model.py`` (``test_noise_tracks_float_filtered_noise``) against float64 sum over antennas of \|G_kr\|^2 X_r' / 2^32, with G = 2^e P^-1 H_f^H computed from the inverter's own inputs (P from the Gram array, and H_f, e and X_r' from the rows).
The test asserts the bound 2^-14 + 2^-16 cond(P) on the relative error of every used stream, one symbol per packet, on three sets of points:

* the 24 points of the accuracy grid (8x8 and 4x4, both channels, 10 to 35 dB),
* 35 dB with 10 and 20 dB noise spreads, at both sizes and on both channels,
* 35 dB i.i.d. at both sizes with zero variances on the port, so that every antenna sits at its floor of 16 and the regularization floor binds.

.. list-table::
   :header-rows: 1

   * - points
     - largest relative error
     - largest share of the bound
     - largest cond(P)
   * - accuracy grid
     - 2.97e-2 (8x8, rho 0.7, 30 dB)
     - 0.186 (8x8, rho 0.7, 20 dB)
     - 23,626
   * - noise spread
     - 7.80e-2 (8x8, rho 0.7, 20 dB spread)
     - 0.618 (8x8, rho 0.7, 20 dB spread)
     - 14,951
   * - regularization floor binding
     - 1.32e-2 (4x4)
     - 0.165 (4x4)
     - 449,772

Before this form, the noise field was mu_k (1 - mu_k) less the squares of the stored coupling terms.
That difference lost N_k on streams whose interference dominates: on subcarrier 190, stream 2, of the 4x4 i.i.d. point at 35 dB, N_k is 2 % of mu_k (1 - mu_k) and the field was 12 % low, and it is now 0.18 % high.
The same column of the table above read 7.0e-03 to 8.4e-02 with the difference form.

Noise spread
~~~~~~~~~~~~

With unequal noise variances the whitening weights w_r are below 1 on the noisier antennas, and the folded rows H_f = W H_n carry w_r a second time.
The first form of the noise field, lambda times the squared norm of row k of P^-1 H_f^H, therefore counted antenna r with w_r^2 instead of 1 and fell below the filtered noise of G y.
The field now weights each antenna by its own variance X_r', which gives the filtered noise in exact arithmetic with or without a spread, and it needs neither lambda nor the weights.
Where every antenna has the same variance, as on the accuracy grid, the two forms give the same field.
We compared the state words of both models at 10 and 35 dB on both channels and sizes and found only the noise field of the spread points changed, and the ``vectors`` and ``fields`` sections of the study print the same grid figures as before.

Each antenna's variance is raised by a uniform draw of 0 to 10 dB or 0 to 20 dB, as at the stress points above, and every combination of spread, size, channel, 30 or 35 dB and zero or saturated priors is run.
The figures are the signed largest per-vector SINR errors over every vector and stream, the worst of the two SNR points, from ``python3 dv/model/study.py vectors``.
``make test`` (``dv/model/test_vector_sinr.py``, ``test_vector_sinr_with_noise_spread``) asserts 0.3 dB on each of the 32 points.
The last column is the largest error of the first form over both SNR points and both kinds of prior, measured with the same points on the model of commit 19179e7.

.. list-table::
   :header-rows: 1

   * - spread (dB)
     - size
     - channel
     - zero priors (dB)
     - saturated priors (dB)
     - first form, largest (dB)
   * - 10
     - 8x8
     - i.i.d.
     - +0.035 (35 dB)
     - -0.207 (35 dB)
     - 8.59
   * - 10
     - 8x8
     - rho 0.7
     - -0.122 (35 dB)
     - -0.100 (35 dB)
     - 7.03
   * - 10
     - 4x4
     - i.i.d.
     - +0.014 (30 dB)
     - -0.029 (30 dB)
     - 6.22
   * - 10
     - 4x4
     - rho 0.7
     - +0.025 (35 dB)
     - -0.033 (30 dB)
     - 6.46
   * - 20
     - 8x8
     - i.i.d.
     - +0.031 (35 dB)
     - +0.062 (35 dB)
     - 15.22
   * - 20
     - 8x8
     - rho 0.7
     - -0.310 (35 dB)
     - -0.306 (30 dB)
     - 17.45
   * - 20
     - 4x4
     - i.i.d.
     - -0.021 (35 dB)
     - +0.028 (30 dB)
     - 9.14
   * - 20
     - 4x4
     - rho 0.7
     - -0.034 (35 dB)
     - +0.094 (35 dB)
     - 15.71

The first form was too high at every point, by 1.96 to 17.45 dB, and the difference form (model of commit fb49048, 35 dB and a 10 dB spread only) by up to 1.02 dB.
With the current field 30 of the 32 points are within 0.3 dB.

The worst point with a 10 dB spread is subcarrier 196, stream 5, of the 8x8 i.i.d. point at 35 dB with saturated priors, where cond(P) is 5,836 and N_k is 1.1 % of mu_k (1 - mu_k).
N_k is 4.9 % high there and the SINR 0.21 dB low, while the bias is within 2e-4 of float64.
The roundings of the noise unit are far smaller, so the error is that of the row of G before its rounding, as at the remaining grid miss (Per-vector SINR below).

The two misses are 8x8 rho 0.7 with a 20 dB spread:

.. list-table::
   :header-rows: 1

   * - point
     - subcarrier, stream
     - cond(P)
     - N_k against float64
     - bias against float64
     - largest error (dB)
   * - 35 dB, zero priors
     - 7, 4
     - 3,673
     - +3.4 %
     - +0.9 %
     - -0.310
   * - 30 dB, saturated priors
     - 61, 4
     - 2,862
     - +3.8 %
     - +1.7 %
     - -0.306

The bias is off as well, so the error arises before the noise unit, in the rows or the inverse, and not in its own roundings.
Both are listed known failures of the test, and 8 of the 16,000 values of each point are off by more than 0.3 dB.
The 30 dB point with zero priors, on the same channel and vectors as the second miss, reaches 0.294 dB.
The N_k check on the inverter's own inputs above also has its largest error, 7.8e-2, on the 8x8 rho 0.7 point with a 20 dB spread.

The estimates do not depend on the noise field, so the stream deviation and the agreement of the stress points stay as they were (``python3 dv/model/study.py stress`` prints the same table with both forms).
The noise-spread cases of ``dv/model/test_mmse_prior.py`` pass as well.

Stored word lengths
-------------------

To separate the stored formats from the rest of the datapath, we apply one format at a time to float64 MMSE on the same points and measure the SINR loss of the unbiased estimates, the largest over streams.

* G rows are rounded to a 12-bit mantissa per component with one exponent per row (the stored format) and, for comparison, to the 16-bit mantissas of the first release.
* The coupling terms are rounded to 10-bit mantissas at the subcarrier's shift c_sh (the stored format) in a pass with each kind of prior of the next section, against the same pass with exact terms.

The figures are the largest loss over 10 to 35 dB, with the SNR where it occurs, from ``python3 dv/model/study.py loss``.

.. list-table::
   :header-rows: 1

   * - size
     - channel
     - G at 12 bits (dB)
     - G at 16 bits (dB)
     - coupling, random priors (dB)
     - coupling, agreeing priors (dB)
     - coupling, disagreeing priors (dB)
   * - 8x8
     - i.i.d.
     - 0.0143 (35 dB)
     - 0.0011 (35 dB)
     - 0.0007 (30 dB)
     - 0.0009 (35 dB)
     - 0.0009 (30 dB)
   * - 8x8
     - rho 0.7
     - 0.0059 (35 dB)
     - 0.0003 (30 dB)
     - 0.0006 (30 dB)
     - 0.0008 (10 dB)
     - 0.0005 (20 dB)
   * - 4x4
     - i.i.d.
     - 0.0144 (35 dB)
     - 0.0006 (35 dB)
     - 0.0021 (35 dB)
     - 0.0006 (30 dB)
     - 0.0015 (35 dB)
   * - 4x4
     - rho 0.7
     - 0.0061 (35 dB)
     - 0.0006 (35 dB)
     - 0.0003 (15 dB)
     - 0.0004 (10 dB)
     - 0.0002 (20 dB)

The 12-bit G costs at most 0.015 dB, against 0.001 dB for 16 bits, and the 10-bit coupling terms cost at most 0.002 dB.
Both are small next to the 0.3 dB budget, which the full datapath meets with the margins of the Results table.

MMSE with priors
----------------

A pass with ``PRIOR`` runs on the same points with one prior record per vector from ``gmd_model/priors.py``:

* random priors, uniform over the 8-bit range, -128 included,
* agreeing priors of magnitude 64 to 127 with the sign of the transmitted bit,
* disagreeing priors of the same magnitudes against it.

At an LLR scale of 1.0, priors of 64 or more make every soft symbol hard, so agreeing priors cancel the interference completely and disagreeing priors cancel it with the wrong symbols.
The float64 reference uses the same first-pass filter G and the coupling terms lambda [P^-1]_kj from float64 P^-1 of the quantized channel and noise.
Its soft symbols are the mean and variance over all levels of each stream, with independent bits of P(b = 0) = 1 / (1 + exp(-L)) and L = L_A x 16 / ls, the exact tanh of the quantized priors in natural units.
It forms z_k = [G y]_k + sum over j != k of lambda [P^-1]_kj x_bar_j, the unbiased estimate z_k / mu_k, the per-vector SINR mu_k^2 / (N_k + sum over j != k of \|lambda [P^-1]_kj\|^2 v_j) and the max-log LLRs of that estimate at that SINR.
Stream k's own prior is used on neither side, so the LLRs are extrinsic.
Scoring is as in the Method section.

The targets are those of the first release: a deviation within 0.3 dB of the SINR of the unbiased estimates on every stream and at least 99.9 % agreement on confident bits, at every point of 10 to 35 dB on both channels.
Every point meets both at both sizes with each kind of prior.
Random priors are also run at an LLR scale of 2.5 (40 in U4.4), where the soft-symbol unit rounds its table index \|L\| R_ls to 1/32 of L / 2 in natural units, and they meet the targets there too.

The table gives, per size, kind of prior, scale and channel, the worst figure over the six SNR points, with the SNR where it occurs.
The last column is the largest error of the per-vector SINR that the demapper receives, against the float64 per-vector SINR, over every vector and stream.
The figures come from ``python3 dv/model/study.py priors``, and ``make test`` (``dv/model/test_wordlength.py``) asserts both targets at each of the 84 points.

.. list-table::
   :header-rows: 1

   * - size
     - priors
     - LLR scale
     - channel
     - largest stream deviation (dB)
     - lowest agreement
     - fewest confident bits
     - largest reported SINR error (dB)
   * - 8x8
     - random
     - 1
     - i.i.d.
     - -0.016 (35 dB)
     - 100.000 % (10 dB)
     - 29,024
     - 0.012 (20 dB)
   * - 8x8
     - random
     - 1
     - rho 0.7
     - -0.010 (30 dB)
     - 100.000 % (10 dB)
     - 22,216
     - 0.449 (30 dB)
   * - 8x8
     - agreeing
     - 1
     - i.i.d.
     - -0.016 (35 dB)
     - 100.000 % (10 dB)
     - 27,404
     - 0.010 (35 dB)
   * - 8x8
     - agreeing
     - 1
     - rho 0.7
     - -0.014 (30 dB)
     - 100.000 % (10 dB)
     - 17,965
     - 0.447 (30 dB)
   * - 8x8
     - disagreeing
     - 1
     - i.i.d.
     - -0.012 (35 dB)
     - 100.000 % (10 dB)
     - 30,651
     - 0.010 (35 dB)
   * - 8x8
     - disagreeing
     - 1
     - rho 0.7
     - -0.010 (35 dB)
     - 99.998 % (30 dB)
     - 25,526
     - 0.447 (30 dB)
   * - 4x4
     - random
     - 1
     - i.i.d.
     - -0.016 (35 dB)
     - 100.000 % (10 dB)
     - 13,630
     - 0.018 (35 dB)
   * - 4x4
     - random
     - 1
     - rho 0.7
     - -0.010 (35 dB)
     - 100.000 % (10 dB)
     - 11,193
     - 0.015 (25 dB)
   * - 4x4
     - agreeing
     - 1
     - i.i.d.
     - -0.014 (35 dB)
     - 100.000 % (10 dB)
     - 12,863
     - 0.016 (35 dB)
   * - 4x4
     - agreeing
     - 1
     - rho 0.7
     - -0.011 (35 dB)
     - 100.000 % (10 dB)
     - 9,014
     - 0.014 (35 dB)
   * - 4x4
     - disagreeing
     - 1
     - i.i.d.
     - -0.014 (35 dB)
     - 100.000 % (10 dB)
     - 14,335
     - 0.016 (35 dB)
   * - 4x4
     - disagreeing
     - 1
     - rho 0.7
     - -0.009 (35 dB)
     - 100.000 % (10 dB)
     - 12,776
     - 0.014 (35 dB)
   * - 8x8
     - random
     - 2.5
     - i.i.d.
     - -0.016 (35 dB)
     - 100.000 % (10 dB)
     - 28,668
     - 0.045 (30 dB)
   * - 8x8
     - random
     - 2.5
     - rho 0.7
     - -0.011 (30 dB)
     - 100.000 % (10 dB)
     - 21,752
     - 0.456 (30 dB)

The last column is measured with a target of its own below.

Per-vector SINR
~~~~~~~~~~~~~~~

The demapper scales every LLR by the per-vector SINR mu_k^2 / V_k that the linear detector forms from the stored N_k, coupling terms and bias.
We compare it with the float64 SINR of the same vector, with the same first-pass filter and cancellation, over every vector and stream of the accuracy grid (8x8 and 4x4, both channels, 10 to 35 dB, 2,000 vectors per point).
Five kinds of prior are run on each point: the random, agreeing and disagreeing priors above, strong priors (magnitudes 64 to 127 with signs independent of the sent bits) and saturated priors (+-127, half of the -127 values sent as -128).
The target is 0.3 dB at every point.
Strong and saturated priors make every soft symbol hard, so N_k is then almost the whole residual variance and its error passes into the SINR unchanged.

.. list-table::
   :header-rows: 1

   * - size
     - channel
     - largest error (dB)
     - largest error with the difference form (dB)
   * - 8x8
     - i.i.d.
     - 0.012 (20 dB)
     - 0.159 (30 dB)
   * - 8x8
     - rho 0.7
     - 0.449 (30 dB), 0.209 at 35 dB
     - 0.345 (35 dB)
   * - 4x4
     - i.i.d.
     - 0.018 (35 dB)
     - 0.551 (35 dB)
   * - 4x4
     - rho 0.7
     - 0.015 (25 dB)
     - 0.259 (25 dB)

Each cell is the worst over the six SNR points and the five kinds, with the SNR where it occurs.
The kinds differ little: at every point the five lie within 0.013 dB of each other, and random priors are the worst of them.
23 of the 24 points meet the target, against 22 with the difference form, whose misses were 4x4 i.i.d. at 35 dB and 8x8 rho 0.7 at 35 dB.
On subcarrier 190, stream 2, of the 4x4 i.i.d. point at 35 dB, the vector where N_k is 2 % of mu_k (1 - mu_k), the error fell from 0.551 dB to 0.014 dB.

The remaining miss is 8x8 rho 0.7 at 30 dB, where all five kinds reach 0.447 to 0.449 dB on subcarrier 175, stream 6.
Its P has cond(P) = 13,202, and row 6 of G is 4.3 % too long (5.3 % relative error in the row), so N_k is 8.8 % high and the bias is 0.9 % off.
The SINR is 10 % low, so the LLRs of that stream on that subcarrier are 10 % too small, and their signs do not change.
The cause is the inverse error of G's row at this condition number (Inverse residual above).
The difference form took N_k from the diagonal of P^-1 and the coupling terms, whose errors were smaller on this subcarrier: its N_k was 0.8 % low there and the SINR 0.045 dB off.
The point is a listed known failure of the test.

The figures come from ``python3 dv/model/study.py vectors``, and ``make test`` (``dv/model/test_vector_sinr.py``) asserts the target at every point and checks that subcarrier 190, stream 2, of the 4x4 i.i.d. point at 35 dB has N_k below 3 % of mu_k (1 - mu_k).
The column with the difference form was measured with the same command and the same test on the model of commit fb49048.
With 10 and 20 dB noise spreads at 30 and 35 dB, 30 of 32 points meet the target (Stored fields, "Noise spread").

Notes
-----

* The demapper's grid value Z carries 10 fraction bits of a grid step, which is coarser than the Q4.14 estimate for QPSK and 16-QAM. At a post-detection SINR near 39 dB one step of Z moves a QPSK LLR by about 15, so bits of that SINR close to a decision boundary can round to zero. No study point reaches that case.
* With the LLR scale at 1.0 many low-confidence bits round to zero, so uncoded hard-decision BER of the 8-bit LLRs is slightly worse than that of float64 max-log. Confident bits are not affected.

Ill-conditioning threshold
--------------------------

The first rule of the ill-conditioning flag marks a subcarrier when the noise enhancement P_kk [P^-1]_kk of a used stream reaches 2^ILL_SHIFT (Interface, "Ill-conditioning flag").
We chose the reset value of ``ILL_SHIFT`` on the bit-true model.
``python3 dv/model/ill_study.py`` prints the flagged subcarriers at every value from 0 to 15, and ``dv/model/test_ill_flag.py`` (``make test``) asserts the figures of this section.
Both run preprocessing only, so they count the flag that the records carry, with all three rules of its mode.

The value must flag every subcarrier of the corner channels below and no subcarrier of the i.i.d. accuracy grid at 10 dB, and it must flag at most 1 % of the subcarriers of the i.i.d. grid at 35 dB in each shape.
Values 4 to 15 meet the first two conditions and values 10 to 15 meet all three.
We take 10, the smallest of them, for two reasons:

* It lies furthest below the corners, whose smallest noise enhancement is 2^15.9. The noise enhancement of dependent columns falls with the SNR, so a low value keeps such channels flagged further down.
* In DRSD mode it is the only value of the six at which the one-antenna channels of the DRSD section carry no confident wrong sign on an unflagged subcarrier (table at the end of this section).

The test fails if the reset value is outside the values that meet the three conditions.

Each corner is 32 subcarriers of an i.i.d. channel with the columns changed as named, sent once with the noise beat at zero (ingest raises it to its floor) and once at 60 dB, in each mode the shape allows.
Rank S/2 is H = A B with A of S/2 columns and B of S/2 rows.
The 8x8 channels run in the large build, the 4x4 channels in the small build and 4 streams on 8 antennas in the large build.
Each cell gives the noise at the floor first.
The last column is the smallest float64 noise enhancement of a subcarrier, taken over its streams' largest.

.. list-table::
   :header-rows: 1

   * - channel
     - antennas x streams
     - mode
     - flagged at every ILL_SHIFT from 0 to 15
     - smallest noise enhancement (log2)
   * - h1 = h0
     - 8x8
     - MMSE
     - 32, 32
     - 17.2, 17.0
   * - h1 = h0
     - 4x4
     - MMSE
     - 32, 32
     - 15.9, 16.4
   * - h1 = h0
     - 4x4
     - DRSD
     - 32, 32
     - 15.9, 16.4
   * - h4 to h7 equal to h0 to h3
     - 8x8
     - MMSE
     - 32, 32
     - 18.1, 18.3
   * - h3 = h0 + h1 - h2
     - 4x4
     - MMSE
     - 32, 32
     - 17.0, 16.9
   * - h3 = h0 + h1 - h2
     - 4x4
     - DRSD
     - 32, 32
     - 17.0, 16.9
   * - h3 = h0 + h1 - h2
     - 8x4
     - MMSE
     - 32, 32
     - 17.3, 17.5
   * - h3 = h0 + h1 - h2
     - 8x4
     - DRSD
     - 32, 32
     - 17.3, 17.5
   * - rank S/2
     - 8x8
     - MMSE
     - 32, 32
     - 18.0, 17.9
   * - rank S/2
     - 4x4
     - MMSE
     - 32, 32
     - 17.1, 17.1
   * - rank S/2
     - 4x4
     - DRSD
     - 32, 32
     - 17.1, 17.1
   * - rank S/2
     - 8x4
     - MMSE
     - 32, 32
     - 16.9, 17.2
   * - rank S/2
     - 8x4
     - DRSD
     - 32, 32
     - 16.9, 17.2

The grid is the accuracy grid's kind of channel (Method above) at 8x8, 4x4 and 4 streams on 8 antennas, 300 subcarriers per point on seeds of its own, in MMSE mode.
At 10 dB no value of 4 and above flags a subcarrier of the i.i.d. grid, and no value of 5 and above one of the rho 0.7 grid.

.. list-table::
   :header-rows: 1

   * - antennas x streams
     - channel
     - SNR (dB)
     - ILL_SHIFT 8
     - ILL_SHIFT 9
     - ILL_SHIFT 10 (reset)
     - ILL_SHIFT 11
     - ILL_SHIFT 12
     - ILL_SHIFT 13
     - largest noise enhancement (log2)
   * - 8x8
     - i.i.d.
     - 10
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 2.9
   * - 8x8
     - i.i.d.
     - 15
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 4.1
   * - 8x8
     - i.i.d.
     - 20
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 5.5
   * - 8x8
     - i.i.d.
     - 25
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 6.8
   * - 8x8
     - i.i.d.
     - 30
     - 5
     - 0
     - 0
     - 0
     - 0
     - 0
     - 8.6
   * - 8x8
     - i.i.d.
     - 35
     - 14
     - 5
     - 1
     - 0
     - 0
     - 0
     - 10.4
   * - 8x8
     - rho 0.7
     - 10
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 4.3
   * - 8x8
     - rho 0.7
     - 15
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 5.5
   * - 8x8
     - rho 0.7
     - 20
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 6.7
   * - 8x8
     - rho 0.7
     - 25
     - 2
     - 0
     - 0
     - 0
     - 0
     - 0
     - 8.7
   * - 8x8
     - rho 0.7
     - 30
     - 46
     - 3
     - 0
     - 0
     - 0
     - 0
     - 9.9
   * - 8x8
     - rho 0.7
     - 35
     - 114
     - 40
     - 9
     - 1
     - 0
     - 0
     - 11.6
   * - 4x4
     - i.i.d.
     - 10
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 3.1
   * - 4x4
     - i.i.d.
     - 15
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 4.4
   * - 4x4
     - i.i.d.
     - 20
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 5.5
   * - 4x4
     - i.i.d.
     - 25
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 7.1
   * - 4x4
     - i.i.d.
     - 30
     - 1
     - 0
     - 0
     - 0
     - 0
     - 0
     - 8.7
   * - 4x4
     - i.i.d.
     - 35
     - 2
     - 2
     - 0
     - 0
     - 0
     - 0
     - 9.3
   * - 4x4
     - rho 0.7
     - 10
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 4.4
   * - 4x4
     - rho 0.7
     - 15
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 5.6
   * - 4x4
     - rho 0.7
     - 20
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 7.5
   * - 4x4
     - rho 0.7
     - 25
     - 4
     - 0
     - 0
     - 0
     - 0
     - 0
     - 8.8
   * - 4x4
     - rho 0.7
     - 30
     - 19
     - 2
     - 0
     - 0
     - 0
     - 0
     - 9.4
   * - 4x4
     - rho 0.7
     - 35
     - 37
     - 16
     - 3
     - 0
     - 0
     - 0
     - 10.3
   * - 8x4
     - i.i.d.
     - 10
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 2.3
   * - 8x4
     - i.i.d.
     - 15
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 2.6
   * - 8x4
     - i.i.d.
     - 20
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 2.5
   * - 8x4
     - i.i.d.
     - 25
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 4.0
   * - 8x4
     - i.i.d.
     - 30
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 2.9
   * - 8x4
     - i.i.d.
     - 35
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 3.2
   * - 8x4
     - rho 0.7
     - 10
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 4.9
   * - 8x4
     - rho 0.7
     - 15
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 4.9
   * - 8x4
     - rho 0.7
     - 20
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 6.7
   * - 8x4
     - rho 0.7
     - 25
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 6.0
   * - 8x4
     - rho 0.7
     - 30
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 6.0
   * - 8x4
     - rho 0.7
     - 35
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 6.0

At the reset value the i.i.d. grid at 35 dB has 1 of 300 subcarriers flagged at 8x8 (0.3 %) and none at 4x4 or at 4 streams on 8 antennas.
The rho 0.7 grid at 35 dB has 9 of 300 flagged at 8x8 (3.0 %), 3 of 300 at 4x4 (1.0 %) and none at 4 streams on 8 antennas, and it has none at 30 dB and below.
The noise enhancement of a channel of full rank grows with the SNR toward its value without regularization, so the largest values of the grid are at 35 dB.

The test compares the bit-true first rule with float64 P_kk [P^-1]_kk on the model's Gram matrix at every value from 0 to 15, on every subcarrier of the corners and the grid.
On the grid the bit-true Q_k m_k 2^(x_k - 52) is within 1.1 % of float64, because [P^-1]_kk keeps 24 bits under the exponent of its matrix.
We therefore leave out a verdict when no stream is more than 1/64 (1.6 %) above 2^s and one is within 1/64 of it.
Of the 186,112 verdicts, 532 fall in that margin (1 at the reset value and none above it), and the other 185,580 agree.
On the 8x8 corners the bit-true inverse can be far from float64 where a pivot is clamped, but both put every subcarrier above 2^15.

The 4x4 and 4-on-8 grid channels sent as DRSD packets are flagged exactly as the MMSE packets at every value, on all 3,600 subcarriers of each shape, because the DRSD floor does not bind there and no Cholesky pivot is clamped.
The DRSD corners are flagged like the MMSE corners where lambda_D equals lambda, and on every subcarrier where the floor binds.

The DRSD section's one-antenna grid (36 points) and its five corner channels carry the confident wrong signs on unflagged subcarriers below, counted as in that section (``cd dv/model && python3 -m gmd_model.drsd_study ill``).

.. list-table::
   :header-rows: 1

   * - ILL_SHIFT
     - one-antenna grid flagged
     - grid wrong signs, unflagged
     - grid points with any
     - corners flagged
     - corner wrong signs, unflagged
   * - 9
     - 846 of 1152
     - 0
     - 0
     - 153 of 160
     - 0
   * - 10
     - 667 of 1152
     - 0
     - 0
     - 138 of 160
     - 0
   * - 11
     - 502 of 1152
     - 3
     - 1
     - 123 of 160
     - 0
   * - 12
     - 348 of 1152
     - 23
     - 2
     - 104 of 160
     - 0
   * - 13
     - 232 of 1152
     - 37
     - 5
     - 89 of 160
     - 9
   * - 14
     - 100 of 1152
     - 201
     - 8
     - 67 of 160
     - 103
   * - 15
     - 18 of 1152
     - 391
     - 9
     - 64 of 160
     - 138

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
Every point of the six SNRs (10 to 35 dB) meets it, the worst with 99.97 %.
The 64-QAM cut set has no target, and its worst point agrees on 99.94 %.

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
     - 0 of 240
   * - i.i.d.
     - QPSK
     - 3
     - 100.00 %
     - 100.00 %
     - 99.99 %
     - 99.99 %
     - 7,200
     - 0 of 240
   * - i.i.d.
     - QPSK
     - 4
     - 100.00 %
     - 100.00 %
     - 99.98 %
     - 99.98 %
     - 9,600
     - 0 of 240
   * - rho 0.7
     - QPSK
     - 2
     - 100.00 %
     - 100.00 %
     - 100.00 %
     - 100.00 %
     - 4,800
     - 0 of 240
   * - rho 0.7
     - QPSK
     - 3
     - 100.00 %
     - 100.00 %
     - 99.75 %
     - 99.75 %
     - 7,200
     - 1 of 240
   * - rho 0.7
     - QPSK
     - 4
     - 100.00 %
     - 100.00 %
     - 99.36 %
     - 99.36 %
     - 9,600
     - 1 of 240
   * - i.i.d.
     - 16-QAM
     - 2
     - 100.00 %
     - 100.00 %
     - 100.00 %
     - 100.00 %
     - 9,600
     - 0 of 240
   * - i.i.d.
     - 16-QAM
     - 3
     - 100.00 %
     - 100.00 %
     - 99.56 %
     - 99.56 %
     - 14,400
     - 0 of 240
   * - i.i.d.
     - 16-QAM
     - 4
     - 99.97 % (10 dB)
     - 99.99 %
     - 99.05 %
     - 99.06 %
     - 19,200
     - 0 of 240
   * - rho 0.7
     - 16-QAM
     - 2
     - 100.00 %
     - 100.00 %
     - 100.00 %
     - 100.00 %
     - 9,600
     - 1 of 240
   * - rho 0.7
     - 16-QAM
     - 3
     - 100.00 %
     - 100.00 %
     - 97.90 %
     - 97.90 %
     - 14,400
     - 2 of 240
   * - rho 0.7
     - 16-QAM
     - 4
     - 100.00 %
     - 100.00 %
     - 94.59 %
     - 94.59 %
     - 19,200
     - 0 of 240
   * - i.i.d.
     - 64-QAM
     - 2
     - 100.00 %
     - 100.00 %
     - 99.59 %
     - 99.59 %
     - 14,400
     - 0 of 240
   * - i.i.d.
     - 64-QAM
     - 3
     - 99.94 % (20 dB)
     - 99.99 %
     - 98.37 %
     - 98.38 %
     - 21,600
     - 0 of 240
   * - i.i.d.
     - 64-QAM
     - 4
     - 99.94 % (20 dB)
     - 99.99 %
     - 95.80 %
     - 95.80 %
     - 28,800
     - 0 of 240
   * - rho 0.7
     - 64-QAM
     - 2
     - 100.00 %
     - 100.00 %
     - 98.22 %
     - 98.22 %
     - 14,400
     - 0 of 240
   * - rho 0.7
     - 64-QAM
     - 3
     - 99.94 % (25 dB)
     - 99.99 %
     - 94.39 %
     - 94.39 %
     - 21,600
     - 0 of 240
   * - rho 0.7
     - 64-QAM
     - 4
     - 99.96 % (25 dB)
     - 99.99 %
     - 91.88 %
     - 91.88 %
     - 28,800
     - 3 of 240

The bit-true model and float64 DRSD differ from max-log by nearly the same amount, so the gap to max-log comes from the SIC and the cut set and not from the word lengths.
lambda_D stayed equal to lambda on every subcarrier of these points.
A subcarrier is counted as flagged when the inverter's A block flags it (a noise enhancement of 2^ILL_SHIFT or a clamped pivot), a rotation clamps a pivot or lambda_D exceeds lambda x 2^ILL_SHIFT, and the flagged subcarriers are included in the agreement figures.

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
     - 100.00 / 100.00 %
     - 100.00 / 100.00 %
     - 100.00 / 99.97 %
     - 100.00 / 100.00 %
     - 100.00 / 99.87 %
     - 100.00 / 99.51 %
   * - b, z in the substitution
     - 100.00 / 100.00 %
     - 100.00 / 100.00 %
     - 100.00 / 99.97 %
     - 100.00 / 100.00 %
     - 100.00 / 99.87 %
     - 100.00 / 99.51 %
   * - r_ij in the substitution
     - 100.00 / 100.00 %
     - 100.00 / 100.00 %
     - 100.00 / 99.97 %
     - 100.00 / 100.00 %
     - 100.00 / 99.87 %
     - 100.00 / 99.51 %
   * - z
     - 100.00 / 100.00 %
     - 100.00 / 100.00 %
     - 100.00 / 99.97 %
     - 100.00 / 100.00 %
     - 100.00 / 99.87 %
     - 100.00 / 99.51 %
   * - r_ij, g_i, rho_ij, s_i and the constants K_c, Q_c
     - 100.00 / 100.00 %
     - 100.00 / 100.00 %
     - 100.00 / 99.93 %
     - 100.00 / 100.00 %
     - 100.00 / 99.87 %
     - 100.00 / 99.51 %
   * - e_i
     - 100.00 / 100.00 %
     - 100.00 / 100.00 %
     - 100.00 / 99.97 %
     - 100.00 / 100.00 %
     - 100.00 / 99.87 %
     - 100.00 / 99.51 %
   * - mu_i
     - 100.00 / 100.00 %
     - 100.00 / 100.00 %
     - 100.00 / 99.97 %
     - 100.00 / 100.00 %
     - 100.00 / 99.87 %
     - 100.00 / 99.51 %
   * - D (rounding of e_i squared)
     - 100.00 / 100.00 %
     - 100.00 / 100.00 %
     - 100.00 / 99.97 %
     - 100.00 / 100.00 %
     - 100.00 / 99.87 %
     - 100.00 / 99.51 %
   * - stored rows of H_n^H W
     - 100.00 / 100.00 %
     - 100.00 / 100.00 %
     - 100.00 / 99.97 %
     - 100.00 / 100.00 %
     - 100.00 / 99.87 %
     - 100.00 / 99.51 %
   * - stored R, 1 / r_ii and 1 / lambda_D
     - 100.00 / 100.00 %
     - 100.00 / 100.00 %
     - 100.00 / 100.00 %
     - 100.00 / 100.00 %
     - 100.00 / 99.84 %
     - 100.00 / 100.00 %
   * - all
     - 100.00 / 100.00 %
     - 100.00 / 100.00 %
     - 100.00 / 100.00 %
     - 100.00 / 100.00 %
     - 100.00 / 100.00 %
     - 100.00 / 100.00 %

No format changes a sign at these points, and the stored factor is the only one whose ideal value brings the one-antenna channels to every LLR within one step.

Stored factor
~~~~~~~~~~~~~

We chose the layout of the stored factor on the two milder one-antenna channels of the corner table below.
Each option rounds float64 R to mantissas of the given width, signs included, under one exponent per rotation or per row, and takes 1 / r_ii exactly from the rounded r_ii, with the detection formats of the DRSD section.
Each entry gives the sign agreement with float64 DRSD and the confident wrong signs on unflagged subcarriers (``python3 -m gmd_model.drsd_study options``).

.. list-table::
   :header-rows: 1

   * - stored R (float64 R rounded)
     - one antenna, others 1/8, 30 dB
     - one antenna, others 1/16, 35 dB
   * - 16 bits, one exponent per rotation
     - 99.87 %, 4 wrong
     - 98.54 %, 0 wrong
   * - 16 bits, one exponent per row
     - 99.87 %, 4 wrong
     - 98.60 %, 0 wrong
   * - 18 bits, one exponent per rotation
     - 100.00 %, 0 wrong
     - 99.87 %, 0 wrong
   * - 20 bits, one exponent per rotation
     - 100.00 %, 0 wrong
     - 100.00 %, 0 wrong

The flag marks 31 of the 32 subcarriers of the 1/16 channel, so its wrong signs are not counted, and its agreement carries the comparison.
One exponent per row gains nothing over one per rotation at 16 bits, because the errors that flip signs are those of the large entries of row 0, which set both exponents.
Only wider mantissas help, and at 20 bits every sign follows float64 DRSD.
The state words hold 20-bit mantissas only without the reciprocals of r_ii, so the front end forms those again.
The forward substitution must then carry the finer values too.
With b, z and R at 18 fraction bits in the substitution instead of 22, agreement on the 1/16 channel falls to 99.84 % (the same run), and ``test_stored_factor_resolves_the_one_antenna_corner`` asserts both results.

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
   * - 14 to 20
     - 0 of 160
     - 0 of 160
     - 100.00 %
     - 4 of 4
     - 0

The noise enhancement of the DR-16 channel is far above 2^ILL_SHIFT, so its subcarriers are flagged at every value.
Its LLRs are zero or of the right sign at every value, where the 16-bit stored factor of earlier revisions gave 12 wrong signs.
From 13 down the floor starts to raise lambda on ordinary 35 dB subcarriers.
Since the floor no longer decides the flag of DR-16, every value from 14 to 20 serves, and we keep the value 16 of the DRSD section.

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
     - 95.02 %
     - 0
     - 0
   * - one antenna, others 1/8, 30 dB
     - 11 of 32
     - 100.00 %
     - 2016
     - 0
   * - one antenna, others 1/16, 35 dB
     - 31 of 32
     - 100.00 %
     - 96
     - 0
   * - duplicated columns, noise at zero
     - 32 of 32
     - 99.74 %
     - 0
     - 0
   * - rank 3 of 4, noise at zero
     - 32 of 32
     - 99.15 %
     - 0
     - 0

The ill-conditioned corners and the first one-antenna channel are flagged on every subcarrier, and their agreement is lowest on flagged LLRs.
The two milder one-antenna channels are flagged on 11 and 31 of 32 subcarriers, and none of the five has a confident wrong sign on an unflagged subcarrier.

The one-antenna grid runs the same channels (antenna 0 of 8 raised 8 times, the others divided by 8, 16 or 64) at 30 and 35 dB with 2 to 4 streams of QPSK or 16-QAM (``python3 -m gmd_model.drsd_study grid``).
The last two columns split the wrong signs into those on subcarriers where float64 gives some stream 1 + SINR at or below 4 and those on subcarriers where the bit-true V-BLAST order differs from float64's.

.. list-table::
   :header-rows: 1

   * - others
     - SNR (dB)
     - streams
     - QAM
     - flagged
     - agreement with float64 DRSD
     - confident bits, unflagged
     - wrong signs
     - of them at low SINR
     - of them with another order
   * - 1/8
     - 30
     - 2
     - QPSK
     - 0 of 32
     - 100.00 %
     - 768
     - 0
     - 0
     - 0
   * - 1/8
     - 30
     - 2
     - 16-QAM
     - 0 of 32
     - 100.00 %
     - 1536
     - 0
     - 0
     - 0
   * - 1/8
     - 30
     - 3
     - QPSK
     - 2 of 32
     - 100.00 %
     - 1080
     - 0
     - 0
     - 0
   * - 1/8
     - 30
     - 3
     - 16-QAM
     - 2 of 32
     - 100.00 %
     - 2160
     - 0
     - 0
     - 0
   * - 1/8
     - 30
     - 4
     - QPSK
     - 11 of 32
     - 100.00 %
     - 1008
     - 0
     - 0
     - 0
   * - 1/8
     - 30
     - 4
     - 16-QAM
     - 11 of 32
     - 100.00 %
     - 2016
     - 0
     - 0
     - 0
   * - 1/8
     - 35
     - 2
     - QPSK
     - 0 of 32
     - 100.00 %
     - 768
     - 0
     - 0
     - 0
   * - 1/8
     - 35
     - 2
     - 16-QAM
     - 0 of 32
     - 100.00 %
     - 1536
     - 0
     - 0
     - 0
   * - 1/8
     - 35
     - 3
     - QPSK
     - 4 of 32
     - 100.00 %
     - 1008
     - 0
     - 0
     - 0
   * - 1/8
     - 35
     - 3
     - 16-QAM
     - 3 of 32
     - 100.00 %
     - 2088
     - 0
     - 0
     - 0
   * - 1/8
     - 35
     - 4
     - QPSK
     - 12 of 32
     - 100.00 %
     - 960
     - 0
     - 0
     - 0
   * - 1/8
     - 35
     - 4
     - 16-QAM
     - 12 of 32
     - 100.00 %
     - 1920
     - 0
     - 0
     - 0
   * - 1/16
     - 30
     - 2
     - QPSK
     - 7 of 32
     - 100.00 %
     - 600
     - 0
     - 0
     - 0
   * - 1/16
     - 30
     - 2
     - 16-QAM
     - 7 of 32
     - 100.00 %
     - 1200
     - 0
     - 0
     - 0
   * - 1/16
     - 30
     - 3
     - QPSK
     - 22 of 32
     - 100.00 %
     - 360
     - 0
     - 0
     - 0
   * - 1/16
     - 30
     - 3
     - 16-QAM
     - 23 of 32
     - 99.91 %
     - 648
     - 0
     - 0
     - 0
   * - 1/16
     - 30
     - 4
     - QPSK
     - 31 of 32
     - 100.00 %
     - 48
     - 0
     - 0
     - 0
   * - 1/16
     - 30
     - 4
     - 16-QAM
     - 31 of 32
     - 99.28 %
     - 96
     - 0
     - 0
     - 0
   * - 1/16
     - 35
     - 2
     - QPSK
     - 8 of 32
     - 100.00 %
     - 576
     - 0
     - 0
     - 0
   * - 1/16
     - 35
     - 2
     - 16-QAM
     - 8 of 32
     - 100.00 %
     - 1152
     - 0
     - 0
     - 0
   * - 1/16
     - 35
     - 3
     - QPSK
     - 24 of 32
     - 100.00 %
     - 288
     - 0
     - 0
     - 0
   * - 1/16
     - 35
     - 3
     - 16-QAM
     - 24 of 32
     - 100.00 %
     - 576
     - 0
     - 0
     - 0
   * - 1/16
     - 35
     - 4
     - QPSK
     - 31 of 32
     - 100.00 %
     - 48
     - 0
     - 0
     - 0
   * - 1/16
     - 35
     - 4
     - 16-QAM
     - 31 of 32
     - 100.00 %
     - 96
     - 0
     - 0
     - 0
   * - 1/64
     - 30
     - 2
     - QPSK
     - 26 of 32
     - 100.00 %
     - 144
     - 0
     - 0
     - 0
   * - 1/64
     - 30
     - 2
     - 16-QAM
     - 27 of 32
     - 100.00 %
     - 240
     - 0
     - 0
     - 0
   * - 1/64
     - 30
     - 3
     - QPSK
     - 31 of 32
     - 99.83 %
     - 36
     - 0
     - 0
     - 0
   * - 1/64
     - 30
     - 3
     - 16-QAM
     - 31 of 32
     - 99.31 %
     - 72
     - 0
     - 0
     - 0
   * - 1/64
     - 30
     - 4
     - QPSK
     - 32 of 32
     - 99.09 %
     - 0
     - 0
     - 0
     - 0
   * - 1/64
     - 30
     - 4
     - 16-QAM
     - 32 of 32
     - 95.02 %
     - 0
     - 0
     - 0
     - 0
   * - 1/64
     - 35
     - 2
     - QPSK
     - 28 of 32
     - 100.00 %
     - 96
     - 0
     - 0
     - 0
   * - 1/64
     - 35
     - 2
     - 16-QAM
     - 28 of 32
     - 100.00 %
     - 192
     - 0
     - 0
     - 0
   * - 1/64
     - 35
     - 3
     - QPSK
     - 32 of 32
     - 100.00 %
     - 0
     - 0
     - 0
     - 0
   * - 1/64
     - 35
     - 3
     - 16-QAM
     - 32 of 32
     - 97.92 %
     - 0
     - 0
     - 0
     - 0
   * - 1/64
     - 35
     - 4
     - QPSK
     - 32 of 32
     - 99.35 %
     - 0
     - 0
     - 0
     - 0
   * - 1/64
     - 35
     - 4
     - 16-QAM
     - 32 of 32
     - 94.01 %
     - 0
     - 0
     - 0
     - 0

No point has a confident wrong sign on an unflagged subcarrier, and 29 of the 36 points also meet the agreement target, among them every point at 1/8 and all but one at 1/16.
At 1/64 the agreement below 99.5 % at six points comes from flagged subcarriers, where the weak streams have an SINR near 0 dB and the LLRs are small.
At 1/16 and 30 dB the point with 4 streams of 16-QAM agrees on 99.28 %, and its confident wrong signs lie on flagged subcarriers, most of them on one whose bit-true order differs from float64's.
``test_one_antenna_grid_agreement`` keeps these 7 points as known failures.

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
     - DRSD bit-true, unbiased
     - DRSD float64, unbiased
     - DRSD float64, biased
     - DRSD float64, unbiased, all 64 candidates
     - MMSE bit-true
   * - 16-QAM
     - 15
     - 32,000
     - 5,901
     - 5,902
     - 6,103
     -
     - 6,157
   * - 16-QAM
     - 20
     - 32,000
     - 2,145
     - 2,139
     - 2,230
     -
     - 3,984
   * - 16-QAM
     - 25
     - 32,000
     - 296
     - 292
     - 315
     -
     - 2,274
   * - 64-QAM
     - 20
     - 48,000
     - 10,478
     - 10,462
     - 10,636
     - 10,470
     - 10,309
   * - 64-QAM
     - 25
     - 48,000
     - 5,759
     - 5,758
     - 5,820
     - 5,671
     - 7,175
   * - 64-QAM
     - 30
     - 48,000
     - 1,136
     - 1,145
     - 1,166
     - 996
     - 4,100

The table is generated by ``cd dv/model && python3 -m gmd_model.drsd_study ber``.
When it was generated again on the model with the MMSE state of 12-bit G rows, only the MMSE column changed, by at most 3 errors a point.

Unbiased slicing makes fewer errors than biased slicing at every point, so the rule of the DRSD section stays.
DRSD beats MMSE at every point but 64-QAM at 20 dB, where it makes 1.6 % more errors at a BER near 0.22.
Float64 DRSD with all 64 candidates is no better there, so the SIC's wrong hard decisions cause it and neither the cut set nor the word lengths.
The BER grid below checks the comparison over the whole SNR range.
At 64-QAM the cut set costs 15 % more errors than all 64 candidates at 30 dB (1,145 against 996).

BER against MMSE
~~~~~~~~~~~~~~~~

The requirements ask for uncoded BER no worse than MMSE on correlated 4x4 channels, with no SNR named, so we check the whole range on a grid fixed before any run.

* Channels are rho 0.7 Kronecker with 4 antennas and 4 streams, the same constellation on every stream.
* The constellations are QPSK, 16-QAM and 64-QAM, and the SNR runs from 10 to 35 dB in steps of 5 dB.
* A point is a run of packets of 64 subcarriers and 16 symbols (1,024 vectors) in the small build, each on its own seed named after the point and the packet index.
  Packets are added until the bit-true MMSE path has at least 200 bit errors, with a cap of 64 packets (65,536 vectors). No point reached the cap.
* MMSE, the bit-true DRSD and float64 DRSD see the same channels, symbols and noise. MMSE slices its unbiased estimates, and both DRSD models decide each bit by the sign of its LLR, a zero LLR deciding for 0.
* The bit-true DRSD runs at the largest LLR scale (255) to keep zero LLRs rare, with ``COUNTER_HYP`` set.

A point passes when DRSD makes at most as many bit errors as MMSE on the same bits.
The table is generated by ``cd dv/model && python3 -m gmd_model.drsd_order grid`` (about 40 s) and is pasted as the script prints it.
It was generated again after the DRSD stored factor and the MMSE state of 12-bit G rows entered the model.
Against the counts before them, no point moved by more than 8 errors or changed its verdict.
``make test`` runs the whole grid in ``dv/model/test_drsd_ber.py`` (about 20 s with two workers), one test for the bit-true model and one for float64 DRSD at every point, with the failing points as strict known failures.
The two DRSD columns use the order of the DRSD section, and the last four columns belong to the order study below.

.. list-table::
   :header-rows: 1

   * - QAM
     - SNR (dB)
     - vectors
     - bits
     - MMSE bit-true
     - DRSD bit-true
     - DRSD float64
     - DRSD <= MMSE
     - bit-true, reduced order
     - bit-true, sequential order
     - float64, reduced order
     - float64, sequential order
   * - QPSK
     - 10
     - 1,024
     - 8,192
     - 1,119
     - 703
     - 710
     - yes
     - 704
     - 690
     - 713
     - 699
   * - QPSK
     - 15
     - 1,024
     - 8,192
     - 576
     - 110
     - 110
     - yes
     - 109
     - 97
     - 109
     - 97
   * - QPSK
     - 20
     - 1,024
     - 8,192
     - 209
     - 4
     - 4
     - yes
     - 4
     - 4
     - 4
     - 4
   * - QPSK
     - 25
     - 2,048
     - 16,384
     - 229
     - 3
     - 3
     - yes
     - 3
     - 0
     - 3
     - 0
   * - QPSK
     - 30
     - 8,192
     - 65,536
     - 226
     - 0
     - 0
     - yes
     - 0
     - 0
     - 0
     - 0
   * - QPSK
     - 35
     - 21,504
     - 172,032
     - 209
     - 0
     - 0
     - yes
     - 0
     - 0
     - 0
     - 0
   * - 16-QAM
     - 10
     - 1,024
     - 16,384
     - 4,241
     - 4,646
     - 4,636
     - no
     - 4,678
     - 4,669
     - 4,668
     - 4,652
   * - 16-QAM
     - 15
     - 1,024
     - 16,384
     - 3,090
     - 3,006
     - 2,994
     - yes
     - 2,998
     - 2,937
     - 2,995
     - 2,940
   * - 16-QAM
     - 20
     - 1,024
     - 16,384
     - 2,100
     - 1,068
     - 1,058
     - yes
     - 956
     - 920
     - 946
     - 909
   * - 16-QAM
     - 25
     - 1,024
     - 16,384
     - 1,116
     - 121
     - 121
     - yes
     - 101
     - 88
     - 101
     - 88
   * - 16-QAM
     - 30
     - 1,024
     - 16,384
     - 414
     - 7
     - 7
     - yes
     - 7
     - 8
     - 7
     - 8
   * - 16-QAM
     - 35
     - 2,048
     - 32,768
     - 330
     - 0
     - 0
     - yes
     - 0
     - 0
     - 0
     - 0
   * - 64-QAM
     - 10
     - 1,024
     - 24,576
     - 8,281
     - 8,572
     - 8,486
     - no
     - 8,629
     - 8,614
     - 8,562
     - 8,528
   * - 64-QAM
     - 15
     - 1,024
     - 24,576
     - 7,033
     - 7,142
     - 7,104
     - no
     - 7,131
     - 7,173
     - 7,088
     - 7,135
   * - 64-QAM
     - 20
     - 1,024
     - 24,576
     - 5,460
     - 5,540
     - 5,546
     - no
     - 5,560
     - 5,531
     - 5,561
     - 5,530
   * - 64-QAM
     - 25
     - 1,024
     - 24,576
     - 3,482
     - 2,899
     - 2,915
     - yes
     - 2,803
     - 2,762
     - 2,819
     - 2,774
   * - 64-QAM
     - 30
     - 1,024
     - 24,576
     - 1,868
     - 466
     - 471
     - yes
     - 438
     - 438
     - 443
     - 441
   * - 64-QAM
     - 35
     - 1,024
     - 24,576
     - 798
     - 36
     - 35
     - yes
     - 36
     - 34
     - 36
     - 34

DRSD beats MMSE at 14 of the 18 points, by a wide margin at every QPSK point, from 20 dB at 16-QAM and from 25 dB at 64-QAM.
It fails at 16-QAM 10 dB (10 % more errors than MMSE) and at 64-QAM 10, 15 and 20 dB (3.5 %, 1.5 % and 1.5 % more), in the bit-true model and in float64 DRSD alike, so the word lengths do not cause it.
These are the points with an MMSE BER above 0.2.
The top-level tests ``drsd_ber_against_mmse_*`` send the first packet of the 10, 20 and 30 dB points through the RTL in both builds.
Their DRSD counts equal the bit-true model's, and their MMSE counts differ slightly because the RTL's MMSE bits come from the record LLRs (4,256 errors instead of 4,241 at 16-QAM 10 dB, for example). 16-QAM 10 dB and 64-QAM 10 and 20 dB fail there as in the grid, and they are known failures of those tests.

Hard-layer order
~~~~~~~~~~~~~~~~

Every rotation takes its hard layers in the V-BLAST order of the full channel.
The ordered SIC of the DRSD chapter (Section 8.3.2.2) solves the reduced problem, in which the soft stream's candidate has been subtracted, so its V-BLAST order is the one with stream r known.
With Q = P^-1 of the A block, the MMSE error of hard stream i given the streams of a set S is det Q_{S+i} / det Q_S, and the inverter already computes Q.
We compare three rules for rotation r, each with ties to the lower index:

* full, today's rule, the hard streams by ascending Q_ii,
* reduced, one step, the hard streams by ascending Q_ii Q_rr - \|Q_ir\|^2, which is Q_rr times the error of stream i with stream r known,
* reduced, sequential, which takes the hard stream of smallest det Q_{S+i} with S = {r}, adds it to S, and repeats.

The float64 rules work on the float64 inverse, and the bit-true rules on the inverter's A-block mantissas with exact integer determinants (``gmd_model/drsd_order.py``, checked against the inverse of the reduced P by ``dv/model/test_drsd_order.py``).
The last four columns of the grid table give the bit errors.

Neither rule closes the gap.
At the four failing points the one-step and the sequential order change the errors by -0.3 % to +0.9 %, and at 16-QAM 10 dB both make slightly more errors than today's order.
Where DRSD already beats MMSE the new order helps at mid SNR: at 16-QAM 20 dB it removes 10 % to 11 % (one step) and 14 % (sequential) of the errors, at 16-QAM 25 dB 17 % and 27 %, and at 64-QAM 25 and 30 dB 3 % to 6 %.

With an exhaustive hard detector DRSD gives exactly the max-log LLRs (the invariant of the DRSD section), so max-log shows where a better hard detector, and so a better order, leads.
We ran exhaustive float64 max-log on the first packet of six grid points (``python3 -m gmd_model.drsd_order bound``, which generates the table in about 22 minutes), at 64-QAM on its first 8 symbols only, because each vector searches 16.7 million hypotheses.

.. list-table::
   :header-rows: 1

   * - QAM
     - SNR (dB)
     - vectors
     - MMSE bit-true
     - max-log
     - DRSD float64
   * - QPSK
     - 10
     - 1,024
     - 1,119
     - 630
     - 710
   * - 16-QAM
     - 10
     - 1,024
     - 4,241
     - 4,484
     - 4,636
   * - 16-QAM
     - 15
     - 1,024
     - 3,090
     - 2,755
     - 2,994
   * - 64-QAM
     - 10
     - 512
     - 4,155
     - 4,286
     - 4,231
   * - 64-QAM
     - 15
     - 512
     - 3,492
     - 3,566
     - 3,590
   * - 64-QAM
     - 20
     - 512
     - 2,738
     - 2,673
     - 2,800

Generated again on the current model, the table changed only in its MMSE column, by one error at four points.

At 16-QAM 10 dB and 64-QAM 10 and 15 dB max-log itself makes 2 % to 6 % more errors than MMSE, so a better hard detector does not lead to the target there.
At 64-QAM 10 dB the SIC even makes fewer errors than max-log, because the bits of the ML vector do not minimize the bit errors.
At 64-QAM 20 dB max-log makes 2.4 % fewer errors than MMSE and DRSD 2.3 % more, so the SIC costs the difference, as the all-64-candidates run of the slicing table also showed.
We also ran float64 DRSD with the SIC of every rotation in all six orders of its three hard layers, keeping the smallest metric of each candidate, which is the chapter's SIC over several detection orders (the first packet of each point, the candidate set of today's order).
The table is generated by ``python3 -m gmd_model.drsd_order every`` (about 15 s). Generated again on the current model, it changed only in its MMSE column, by at most 3 errors a point.

.. list-table::
   :header-rows: 1

   * - QAM
     - SNR (dB)
     - vectors
     - MMSE bit-true
     - DRSD float64
     - DRSD float64, SIC in every order
   * - 16-QAM
     - 10
     - 1,024
     - 4,241
     - 4,636
     - 4,529
   * - 16-QAM
     - 15
     - 1,024
     - 3,090
     - 2,994
     - 2,789
   * - 16-QAM
     - 20
     - 1,024
     - 2,100
     - 1,058
     - 803
   * - 64-QAM
     - 10
     - 1,024
     - 8,281
     - 8,486
     - 8,504
   * - 64-QAM
     - 15
     - 1,024
     - 7,033
     - 7,104
     - 7,061
   * - 64-QAM
     - 20
     - 1,024
     - 5,460
     - 5,546
     - 5,418
   * - 64-QAM
     - 25
     - 1,024
     - 3,482
     - 2,915
     - 2,583

The SIC in every order closes 64-QAM 20 dB on this packet (5,418 errors against 5,460) and leaves the other three failing points failing.
It needs six times the SIC lanes of today's design at the same vector rate, so we have not taken it further.

The result for the design is:

* The requirement's BER target is not met at 16-QAM 10 dB and 64-QAM 10, 15 and 20 dB, and at the first three of these exhaustive max-log does not meet it either on the vectors above. The other 14 points meet it. Only a SIC in several orders reached 64-QAM 20 dB.
* The models and the RTL keep the V-BLAST order of the full channel. The per-rotation order stays a study result, because it narrows no failing point and would need four orders on ``gmd_order_if`` instead of one.


Priors in DRSD
~~~~~~~~~~~~~~

With ``PRIOR`` the bit-true model adds the prior tables of the DRSD section to every lane and returns extrinsic LLRs.
We compare it with float64 DRSD given the same priors in natural units, L_A / (ls / 16), which keeps the candidates and hard decisions of float64 DRSD and subtracts each bit's own prior at the end.
Sign agreement is counted as in the setup above, on packets of the same size and settings (40 subcarriers, 5 symbols, LLR scale 1.0, ``COUNTER_HYP`` set), with one prior record per vector drawn from ``gmd_model/priors.py``:

* random, uniform 8-bit values from -128 to 127,
* agreeing, magnitudes from 64 to 127 with the sign of the transmitted bit (positive for 0),
* disagreeing, the same magnitudes with the opposite sign.

The target is the 99.5 % of the DRSD accuracy grid, where the candidate set holds all M points (QPSK and 16-QAM, 2 to 4 streams, both channels, 10 to 35 dB).
Every one of its 72 points meets it with each kind of prior.
The worst point agrees on 99.88 % (disagreeing priors, rho 0.7, two QPSK streams, 10 dB).
The 64-QAM cut set has no target, and its worst point agrees on 99.81 % (random priors, i.i.d., three streams, 10 dB).

Large priors at this scale saturate many output LLRs, so the table also gives the share of saturated bit-true LLRs and the agreement on the others.
The last column compares the bit-true LLRs with exhaustive float64 max-log with the same priors on the first 4 subcarriers of each point (none at four streams of 64-QAM).

.. list-table::
   :header-rows: 1

   * - priors
     - channel
     - QAM
     - worst point
     - all points
     - saturated
     - unsaturated
     - bit-true vs max-log with priors
     - bits
   * - random
     - iid
     - QPSK
     - 100.00 % (2 streams, 10 dB)
     - 100.00 %
     - 61.87 %
     - 100.00 %
     - 93.06 %
     - 21,600
   * - random
     - rho 0.7
     - QPSK
     - 99.94 % (4 streams, 20 dB)
     - 100.00 %
     - 56.31 %
     - 99.99 %
     - 89.63 %
     - 21,600
   * - random
     - iid
     - 16-QAM
     - 99.97 % (4 streams, 10 dB)
     - 100.00 %
     - 45.41 %
     - 100.00 %
     - 81.94 %
     - 43,200
   * - random
     - rho 0.7
     - 16-QAM
     - 99.94 % (2 streams, 10 dB)
     - 100.00 %
     - 36.64 %
     - 99.99 %
     - 77.45 %
     - 43,200
   * - random
     - iid
     - 64-QAM
     - 99.81 % (3 streams, 10 dB)
     - 99.98 %
     - 43.49 %
     - 99.96 %
     - 78.33 %
     - 64,800
   * - random
     - rho 0.7
     - 64-QAM
     - 99.94 % (3 streams, 25 dB)
     - 99.99 %
     - 40.24 %
     - 99.98 %
     - 70.47 %
     - 64,800
   * - agreeing
     - iid
     - QPSK
     - 100.00 % (2 streams, 10 dB)
     - 100.00 %
     - 73.96 %
     - 100.00 %
     - 99.49 %
     - 21,600
   * - agreeing
     - rho 0.7
     - QPSK
     - 99.94 % (4 streams, 10 dB)
     - 100.00 %
     - 72.03 %
     - 99.98 %
     - 99.07 %
     - 21,600
   * - agreeing
     - iid
     - 16-QAM
     - 100.00 % (2 streams, 10 dB)
     - 100.00 %
     - 68.92 %
     - 100.00 %
     - 96.55 %
     - 43,200
   * - agreeing
     - rho 0.7
     - 16-QAM
     - 100.00 % (2 streams, 10 dB)
     - 100.00 %
     - 67.11 %
     - 100.00 %
     - 92.73 %
     - 43,200
   * - agreeing
     - iid
     - 64-QAM
     - 99.90 % (4 streams, 15 dB)
     - 99.99 %
     - 68.65 %
     - 99.98 %
     - 92.44 %
     - 64,800
   * - agreeing
     - rho 0.7
     - 64-QAM
     - 99.94 % (4 streams, 25 dB)
     - 99.99 %
     - 68.51 %
     - 99.96 %
     - 89.67 %
     - 64,800
   * - disagreeing
     - iid
     - QPSK
     - 100.00 % (2 streams, 10 dB)
     - 100.00 %
     - 60.63 %
     - 100.00 %
     - 85.88 %
     - 21,600
   * - disagreeing
     - rho 0.7
     - QPSK
     - 99.88 % (2 streams, 10 dB)
     - 100.00 %
     - 55.05 %
     - 99.99 %
     - 82.78 %
     - 21,600
   * - disagreeing
     - iid
     - 16-QAM
     - 99.96 % (3 streams, 15 dB)
     - 100.00 %
     - 45.63 %
     - 99.99 %
     - 76.46 %
     - 43,200
   * - disagreeing
     - rho 0.7
     - 16-QAM
     - 99.97 % (4 streams, 15 dB)
     - 100.00 %
     - 39.79 %
     - 100.00 %
     - 72.34 %
     - 43,200
   * - disagreeing
     - iid
     - 64-QAM
     - 99.92 % (2 streams, 35 dB)
     - 99.98 %
     - 52.79 %
     - 99.96 %
     - 69.42 %
     - 64,800
   * - disagreeing
     - rho 0.7
     - 64-QAM
     - 99.94 % (3 streams, 20 dB)
     - 99.99 %
     - 52.94 %
     - 99.98 %
     - 63.36 %
     - 64,800

The gap to max-log with priors is the cost of the prior-free hard layers.
A strong prior that contradicts the channel makes max-log choose hard-layer hypotheses that the SIC never examines, because the slicing ignores the priors.
With disagreeing priors on rho 0.7 channels the bit-true LLRs keep the sign of max-log with priors on only 63 % of the 64-QAM bits and 72 % of the 16-QAM bits.
Agreeing priors keep 89.7 % to 99.5 %.
The figures follow from the algorithm and not from the word lengths, since float64 DRSD agrees with the bit-true model on at least 99.81 % of the bits at every point.

The table comes from ``cd dv/model && python3 -m gmd_model.drsd_study priors`` (about 90 s).
``make test`` (``dv/model/test_drsd_prior.py``) asserts the 99.5 % target at each of the 72 points with each kind of prior and also checks the following:

* With every prior zero, the bit-true records and the float64 LLRs equal those without priors exactly.
* With an exhaustive hard detector, float64 DRSD with priors equals brute-force max-log with priors to float64 rounding on 1 to 4 streams of every DRSD constellation.
* Bit for bit, the per-layer tables and the partition minima over candidates and exhaustive hard layers equal max-log with priors over every hypothesis of the rotation, with each bit's prior term summed directly on the block's integers.
* A 64-QAM soft stream near (+5, 0) with large agreeing priors (DR-29) reports -127 for its first I bit, with and without ``COUNTER_HYP``.
* The prior terms A saturate at the 40-bit rails when lambda_D fills its field and the LLR scale is 1.

DRSD pair mode
--------------

Pair mode enumerates two soft streams per rotation (DRSD pair mode, "Candidates"), so each rotation resolves only the remaining streams by SIC.
The bit-true model is ``gmd_model.drsd_pair``, and float64 pair DRSD applies the same candidate rule to float estimates.
``dv/model/test_drsd_pair.py`` checks the model on itself, including the invariant that with the full pair set at 2 streams float64 pair DRSD equals exhaustive max-log with and without priors.

Pairing rule
~~~~~~~~~~~~

The pairing rule decides which streams share a rotation and which of the two is enumerated first (layer 3).
We compared four rules on float64 pair DRSD:

* SW, the strongest stream with the weakest, as in the table of the pair mode section. At 4 streams the pairs are {o_0, o_3} and {o_1, o_2}, and at 3 streams {o_0, o_2} is soft over o_1, then {o_2, o_1} over o_0.
* SW, weak first, the same pairs with the two streams of every pair swapped.
* NB, neighbours in the V-BLAST order. At 4 streams the pairs are {o_0, o_1} and {o_2, o_3}, and at 3 streams {o_0, o_1} is soft over o_2, then {o_1, o_2} over o_0.
* NB, weak first, the NB pairs swapped.

At 2 streams both groupings make the same pair, so only the order within it differs and the NB columns repeat the SW ones.
Note that rotation 1 of the 3-stream table enumerates o_2 before o_1, so "weak first" enumerates o_1 first there.

Setup:

* Channels, link generator and packets are those of the DRSD BER grid (rho 0.7, as many antennas as streams, 64 subcarriers and 16 symbols per packet in the small build, float64 inputs as in the DRSD setup), with ``COUNTER_HYP`` set. Each rule runs on the same vectors.
* A point adds packets until SW has at least 2,000 bit errors, with a cap of 24 packets (24,576 vectors). The SNRs are those where the BER is measurable: 10 to 20 dB for QPSK, 15 to 30 dB for 16-QAM and 20 to 35 dB for 64-QAM.
* A bit counts as 1 when its LLR is negative.
* The z columns compare each rule with SW on the same bits: z = (n_worse - n_better) / sqrt(n_worse + n_better), where n_worse counts the bits that only the rule gets wrong and n_better those that only SW gets wrong. A positive z means more errors than SW.

The weighing was fixed before the runs.
Every point with at least 50 errors for some rule weighs the same, whatever its BER, and a rule's score is the geometric mean over these points of its errors divided by those of SW.
The rule with the lowest score replaces SW only if it also beats SW on the pooled bits of all points with z of -3 or below.

The table comes from ``cd dv/model && python3 -m gmd_model.drsd_pair_study rules``.

.. list-table::
   :header-rows: 1

   * - streams
     - QAM
     - SNR (dB)
     - vectors
     - SW
     - SW, weak first
     - NB
     - NB, weak first
     - z, SW weak first
     - z, NB
     - z, NB weak first
   * - 4
     - QPSK
     - 10
     - 4,096
     - 2,350
     - 2,350
     - 2,359
     - 2,359
     - +0.0
     - +0.4
     - +0.4
   * - 4
     - QPSK
     - 15
     - 24,576
     - 1,516
     - 1,516
     - 1,621
     - 1,621
     - +0.0
     - +4.4
     - +4.4
   * - 4
     - QPSK
     - 20
     - 24,576
     - 42
     - 42
     - 53
     - 53
     - +0.0
     - +1.8
     - +1.8
   * - 4
     - 16-QAM
     - 15
     - 1,024
     - 2,586
     - 2,624
     - 2,601
     - 2,600
     - +3.0
     - +0.6
     - +0.6
   * - 4
     - 16-QAM
     - 20
     - 3,072
     - 2,211
     - 2,343
     - 2,298
     - 2,439
     - +6.7
     - +3.0
     - +7.0
   * - 4
     - 16-QAM
     - 25
     - 24,576
     - 1,186
     - 2,061
     - 1,545
     - 2,493
     - +26.5
     - +12.1
     - +30.8
   * - 4
     - 16-QAM
     - 30
     - 24,576
     - 36
     - 321
     - 65
     - 432
     - +16.5
     - +3.7
     - +19.7
   * - 4
     - 64-QAM
     - 20
     - 1,024
     - 5,272
     - 5,178
     - 5,256
     - 5,270
     - -2.8
     - -0.4
     - -0.1
   * - 4
     - 64-QAM
     - 25
     - 1,024
     - 2,344
     - 2,374
     - 2,414
     - 2,452
     - +1.2
     - +2.6
     - +3.6
   * - 4
     - 64-QAM
     - 30
     - 6,144
     - 2,134
     - 3,635
     - 2,633
     - 3,634
     - +30.6
     - +12.1
     - +29.6
   * - 4
     - 64-QAM
     - 35
     - 24,576
     - 796
     - 3,581
     - 1,725
     - 3,603
     - +48.7
     - +22.3
     - +49.5
   * - 3
     - QPSK
     - 10
     - 5,120
     - 2,013
     - 2,013
     - 2,013
     - 2,013
     - +0.0
     - +0.0
     - +0.0
   * - 3
     - QPSK
     - 15
     - 24,576
     - 1,370
     - 1,370
     - 1,370
     - 1,370
     - +0.0
     - +0.0
     - +0.0
   * - 3
     - QPSK
     - 20
     - 24,576
     - 103
     - 103
     - 103
     - 103
     - +0.0
     - +0.0
     - +0.0
   * - 3
     - 16-QAM
     - 15
     - 2,048
     - 3,807
     - 3,794
     - 3,817
     - 3,805
     - -0.6
     - +0.7
     - -0.1
   * - 3
     - 16-QAM
     - 20
     - 4,096
     - 2,136
     - 2,212
     - 2,054
     - 2,184
     - +3.5
     - -6.0
     - +2.4
   * - 3
     - 16-QAM
     - 25
     - 24,576
     - 1,513
     - 1,826
     - 1,227
     - 1,695
     - +9.7
     - -13.6
     - +6.1
   * - 3
     - 16-QAM
     - 30
     - 24,576
     - 190
     - 313
     - 74
     - 258
     - +6.5
     - -9.7
     - +3.9
   * - 3
     - 64-QAM
     - 20
     - 1,024
     - 3,365
     - 3,392
     - 3,385
     - 3,399
     - +1.0
     - +1.0
     - +1.3
   * - 3
     - 64-QAM
     - 25
     - 2,048
     - 2,948
     - 3,043
     - 2,869
     - 3,015
     - +3.1
     - -3.2
     - +2.3
   * - 3
     - 64-QAM
     - 30
     - 7,168
     - 2,069
     - 2,647
     - 1,787
     - 2,464
     - +13.7
     - -9.0
     - +10.0
   * - 3
     - 64-QAM
     - 35
     - 24,576
     - 1,100
     - 1,736
     - 724
     - 1,555
     - +15.4
     - -11.9
     - +11.6
   * - 2
     - QPSK
     - 10
     - 9,216
     - 2,113
     - 2,113
     - 2,113
     - 2,113
     - +0.0
     - +0.0
     - +0.0
   * - 2
     - QPSK
     - 15
     - 24,576
     - 1,143
     - 1,143
     - 1,143
     - 1,143
     - +0.0
     - +0.0
     - +0.0
   * - 2
     - QPSK
     - 20
     - 24,576
     - 167
     - 167
     - 167
     - 167
     - +0.0
     - +0.0
     - +0.0
   * - 2
     - 16-QAM
     - 15
     - 3,072
     - 2,852
     - 2,857
     - 2,852
     - 2,857
     - +0.3
     - +0.0
     - +0.3
   * - 2
     - 16-QAM
     - 20
     - 7,168
     - 2,236
     - 2,327
     - 2,236
     - 2,327
     - +6.0
     - +0.0
     - +6.0
   * - 2
     - 16-QAM
     - 25
     - 24,576
     - 1,245
     - 1,550
     - 1,245
     - 1,550
     - +13.6
     - +0.0
     - +13.6
   * - 2
     - 16-QAM
     - 30
     - 24,576
     - 112
     - 222
     - 112
     - 222
     - +10.0
     - +0.0
     - +10.0
   * - 2
     - 64-QAM
     - 20
     - 2,048
     - 3,223
     - 3,299
     - 3,223
     - 3,299
     - +3.4
     - +0.0
     - +3.4
   * - 2
     - 64-QAM
     - 25
     - 3,072
     - 2,181
     - 2,302
     - 2,181
     - 2,302
     - +5.0
     - +0.0
     - +5.0
   * - 2
     - 64-QAM
     - 30
     - 14,336
     - 2,007
     - 2,372
     - 2,007
     - 2,372
     - +12.4
     - +0.0
     - +12.4
   * - 2
     - 64-QAM
     - 35
     - 24,576
     - 941
     - 1,232
     - 941
     - 1,232
     - +11.4
     - +0.0
     - +11.4

The scores over all 33 points are 1.000 for SW, 1.013 for NB, 1.265 for SW weak first and 1.281 for NB weak first, so SW stays.
On the 4x4 points alone SW leads further (NB 1.223, SW weak first 1.553, NB weak first 1.682).

* Enumerating the stronger stream first makes fewer errors at nearly every point where the order matters, up to 9 times fewer at 4 streams of 16-QAM at 30 dB (36 against 321 errors). Only 64-QAM 20 dB at 4 streams (z -2.8, BER near 0.21) and 16-QAM 15 dB at 3 streams (z -0.6) go the other way for SW, neither with a z of -3 or below.
* At 4 streams NB makes more errors than SW at every point but 64-QAM 20 dB, with z of 3 or more at QPSK 15 dB, 16-QAM 20 to 30 dB and 64-QAM 30 and 35 dB, and up to 2.2 times as many at 64-QAM 35 dB.
* At 3 streams NB is better than SW at 16-QAM from 20 dB and at 64-QAM from 25 dB (z from -3.2 to -13.6), with 15 % fewer errors by the score. A rule that pairs neighbours at 3 streams and keeps SW at 4 would take this gain, but it is none of the candidates, and we leave that choice to the design.
* QPSK at 2 and 3 streams gives the same decisions under every rule. All 16 pairs are examined, and at 3 streams the one hard layer is sliced by sign, which is its best point because every QPSK point has the same energy. The search is therefore exhaustive and the signs are those of max-log.

The provisional rule of the pair mode section stands: the strongest stream with the weakest, the stronger of the pair enumerated first.

Sign agreement in pair mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bit-true pair model is compared with float64 pair DRSD on the points of the DRSD sign agreement grid: both channels, 10 to 35 dB, 2 to 4 streams, QPSK, 16-QAM and 64-QAM, one packet of 40 subcarriers and 5 symbols per point, with the packets, scaling and sign rule of the DRSD setup and ``COUNTER_HYP`` set.
Both sides use the pairing rule above and the same candidate rule, so only the word lengths differ.
The target is at least 99.5 % agreement at every point, 64-QAM included.
Every one of the 108 points meets it, the worst with 99.92 % (i.i.d., 20 dB, 3 streams of 64-QAM).

At 64-QAM we also compare with exhaustive float64 max-log on ``||y_n - H_n x||^2 / lambda_D``, over all 40 subcarriers at 2 and 3 streams and over the first 4 at 4 streams, as in the DRSD table.
The two columns against max-log differ by at most 0.01 %, so the gap to max-log comes from the SIC and the pair candidate set.
Against the one-stream DRSD table, pair mode agrees more often with max-log at 4 streams (92.85 % against 91.88 % on rho 0.7 channels, 97.19 % against 95.80 % on i.i.d. ones) and at 3 streams on rho 0.7 channels (94.77 % against 94.39 %).
It agrees less often at 2 streams (97.10 % against 98.22 % on rho 0.7 channels, 99.44 % against 99.59 % on i.i.d. ones) and at 3 streams on i.i.d. channels (97.88 % against 98.37 %).
We have not analysed these differences further.

.. list-table::
   :header-rows: 1

   * - channel
     - QAM
     - streams
     - worst point
     - all points
     - bit-true vs max-log
     - float64 pair DRSD vs max-log
     - bits
     - flagged subcarriers
   * - i.i.d.
     - QPSK
     - 2
     - 100.00 %
     - 100.00 %
     -
     -
     - 4,800
     - 0 of 240
   * - i.i.d.
     - QPSK
     - 3
     - 100.00 %
     - 100.00 %
     -
     -
     - 7,200
     - 0 of 240
   * - i.i.d.
     - QPSK
     - 4
     - 100.00 %
     - 100.00 %
     -
     -
     - 9,600
     - 0 of 240
   * - rho 0.7
     - QPSK
     - 2
     - 100.00 %
     - 100.00 %
     -
     -
     - 4,800
     - 0 of 240
   * - rho 0.7
     - QPSK
     - 3
     - 100.00 %
     - 100.00 %
     -
     -
     - 7,200
     - 1 of 240
   * - rho 0.7
     - QPSK
     - 4
     - 100.00 %
     - 100.00 %
     -
     -
     - 9,600
     - 1 of 240
   * - i.i.d.
     - 16-QAM
     - 2
     - 100.00 %
     - 100.00 %
     -
     -
     - 9,600
     - 0 of 240
   * - i.i.d.
     - 16-QAM
     - 3
     - 100.00 %
     - 100.00 %
     -
     -
     - 14,400
     - 0 of 240
   * - i.i.d.
     - 16-QAM
     - 4
     - 100.00 %
     - 100.00 %
     -
     -
     - 19,200
     - 0 of 240
   * - rho 0.7
     - 16-QAM
     - 2
     - 100.00 %
     - 100.00 %
     -
     -
     - 9,600
     - 1 of 240
   * - rho 0.7
     - 16-QAM
     - 3
     - 100.00 %
     - 100.00 %
     -
     -
     - 14,400
     - 2 of 240
   * - rho 0.7
     - 16-QAM
     - 4
     - 100.00 %
     - 100.00 %
     -
     -
     - 19,200
     - 0 of 240
   * - i.i.d.
     - 64-QAM
     - 2
     - 100.00 %
     - 100.00 %
     - 99.44 %
     - 99.44 %
     - 14,400
     - 0 of 240
   * - i.i.d.
     - 64-QAM
     - 3
     - 99.92 % (20 dB)
     - 99.99 %
     - 97.88 %
     - 97.89 %
     - 21,600
     - 0 of 240
   * - i.i.d.
     - 64-QAM
     - 4
     - 99.96 % (20 dB)
     - 99.99 %
     - 97.19 %
     - 97.19 %
     - 28,800
     - 0 of 240
   * - rho 0.7
     - 64-QAM
     - 2
     - 99.96 % (10 dB)
     - 99.99 %
     - 97.10 %
     - 97.11 %
     - 14,400
     - 0 of 240
   * - rho 0.7
     - 64-QAM
     - 3
     - 99.94 % (25 dB)
     - 99.99 %
     - 94.77 %
     - 94.78 %
     - 21,600
     - 0 of 240
   * - rho 0.7
     - 64-QAM
     - 4
     - 100.00 %
     - 100.00 %
     - 92.85 %
     - 92.85 %
     - 28,800
     - 3 of 240


The table comes from ``cd dv/model && python3 -m gmd_model.drsd_pair_study accuracy``.
``make test`` asserts the target at each point in ``dv/model/test_drsd_pair_figures.py::test_sign_agreement_with_float_pair_drsd`` on the same packets, without the max-log columns.

BER in pair mode
~~~~~~~~~~~~~~~~

We count uncoded bit errors on the grid of the DRSD BER section (rho 0.7, 4 streams and 4 antennas, QPSK to 64-QAM, 10 to 35 dB), on the same packets and with the same stopping rule (at least 200 MMSE bit errors, at most 64 packets).
Pair mode and one-stream DRSD run bit-true at the LLR scale of 255 with ``COUNTER_HYP`` set, and MMSE slices its unbiased estimates.
Exhaustive float64 max-log runs on the first packet of each point, at 64-QAM on its first 8 symbols only (512 vectors), and the max-log columns count MMSE on the same vectors.

The targets are that pair mode is no worse than one-stream DRSD at every point, and no worse than MMSE wherever exhaustive max-log is no worse than MMSE.
Since every detector sees the same bits, we judge "no worse" by the bits on which only one of the two detectors errs.
With n_worse the bits that only the first gets wrong and n_better those that only the second gets wrong, z = (n_worse - n_better) / sqrt(n_worse + n_better) is close to a standard normal variable when both have the same error rate.
The first detector counts as worse when z is above 3.
This threshold was fixed before the runs. It keeps the chance that any of the 36 comparisons fails by chance near 5 %.
The same rule decides whether max-log is no worse than MMSE.

.. list-table::
   :header-rows: 1

   * - QAM
     - SNR (dB)
     - vectors
     - bits
     - MMSE
     - DRSD
     - pair DRSD
     - z, pair against DRSD
     - z, pair against MMSE
     - max-log vectors
     - MMSE on them
     - max-log
     - z, max-log against MMSE
     - pair <= DRSD
     - pair <= MMSE
   * - QPSK
     - 10
     - 1,024
     - 8,192
     - 1,119
     - 703
     - 637
     - -4.9
     - -15.1
     - 1,024
     - 1,119
     - 630
     - -15.5
     - met
     - met
   * - QPSK
     - 15
     - 1,024
     - 8,192
     - 576
     - 110
     - 81
     - -4.3
     - -20.8
     - 1,024
     - 576
     - 67
     - -21.6
     - met
     - met
   * - QPSK
     - 20
     - 1,024
     - 8,192
     - 209
     - 4
     - 3
     - -1.0
     - -14.3
     - 1,024
     - 209
     - 3
     - -14.3
     - met
     - met
   * - QPSK
     - 25
     - 2,048
     - 16,384
     - 229
     - 3
     - 0
     - -1.7
     - -15.1
     - 1,024
     - 139
     - 0
     - -11.8
     - met
     - met
   * - QPSK
     - 30
     - 8,192
     - 65,536
     - 226
     - 0
     - 0
     - +0.0
     - -15.0
     - 1,024
     - 41
     - 0
     - -6.4
     - met
     - met
   * - QPSK
     - 35
     - 21,504
     - 172,032
     - 209
     - 0
     - 0
     - +0.0
     - -14.5
     - 1,024
     - 13
     - 0
     - -3.6
     - met
     - met
   * - 16-QAM
     - 10
     - 1,024
     - 16,384
     - 4,241
     - 4,646
     - 4,491
     - -4.3
     - +4.6
     - 1,024
     - 4,241
     - 4,484
     - +4.6
     - met
     - not applied
   * - 16-QAM
     - 15
     - 1,024
     - 16,384
     - 3,090
     - 3,006
     - 2,804
     - -6.7
     - -5.6
     - 1,024
     - 3,090
     - 2,755
     - -6.7
     - met
     - met
   * - 16-QAM
     - 20
     - 1,024
     - 16,384
     - 2,100
     - 1,068
     - 811
     - -11.9
     - -28.6
     - 1,024
     - 2,100
     - 699
     - -31.4
     - met
     - met
   * - 16-QAM
     - 25
     - 1,024
     - 16,384
     - 1,116
     - 121
     - 34
     - -8.7
     - -32.3
     - 1,024
     - 1,116
     - 27
     - -32.6
     - met
     - met
   * - 16-QAM
     - 30
     - 1,024
     - 16,384
     - 414
     - 7
     - 2
     - -1.7
     - -20.2
     - 1,024
     - 414
     - 0
     - -20.3
     - met
     - met
   * - 16-QAM
     - 35
     - 2,048
     - 32,768
     - 330
     - 0
     - 0
     - +0.0
     - -18.2
     - 1,024
     - 137
     - 0
     - -11.7
     - met
     - met
   * - 64-QAM
     - 10
     - 1,024
     - 24,576
     - 8,281
     - 8,572
     - 8,423
     - -2.5
     - +2.0
     - 512
     - 4,155
     - 4,286
     - +2.4
     - met
     - met
   * - 64-QAM
     - 15
     - 1,024
     - 24,576
     - 7,033
     - 7,142
     - 7,090
     - -1.0
     - +0.9
     - 512
     - 3,492
     - 3,566
     - +1.5
     - met
     - met
   * - 64-QAM
     - 20
     - 1,024
     - 24,576
     - 5,460
     - 5,540
     - 5,380
     - -3.7
     - -1.3
     - 512
     - 2,738
     - 2,673
     - -1.4
     - met
     - met
   * - 64-QAM
     - 25
     - 1,024
     - 24,576
     - 3,482
     - 2,899
     - 2,517
     - -10.6
     - -17.5
     - 512
     - 1,726
     - 1,164
     - -14.5
     - met
     - met
   * - 64-QAM
     - 30
     - 1,024
     - 24,576
     - 1,868
     - 466
     - 293
     - -10.1
     - -37.3
     - 512
     - 977
     - 114
     - -28.2
     - met
     - met
   * - 64-QAM
     - 35
     - 1,024
     - 24,576
     - 798
     - 36
     - 25
     - -1.4
     - -27.4
     - 512
     - 392
     - 0
     - -19.8
     - met
     - met


Pair mode makes fewer bit errors than one-stream DRSD at every point that has errors, with z from -1.0 to -11.9, and ties at 0 errors at the three points where neither makes any.
It is no worse than MMSE at every point where the target applies.

* At 16-QAM 10 dB pair mode makes 5.9 % more errors than MMSE (z +4.6), and max-log makes 5.7 % more (z +4.6), so the MMSE target does not apply there. One-stream DRSD makes 9.6 % more.
* At 64-QAM 10 and 15 dB pair mode makes 1.7 % and 0.8 % more errors than MMSE (z +2.0 and +0.9), which the rule above counts as no worse. Max-log makes 3.2 % and 2.1 % more than MMSE on its 512 vectors, with z +2.4 and +1.5, so the target applies at both. Under the count comparison of the one-stream grid (at most as many errors as MMSE) both points would miss.
* At 64-QAM 20 dB, where one-stream DRSD misses the MMSE target, pair mode makes 1.5 % fewer errors than MMSE.

The table comes from ``cd dv/model && python3 -m gmd_model.drsd_pair_study ber``, which ran for about 35 minutes on a shared machine, nearly all of it in the 64-QAM max-log columns.
``make test`` runs the grid without max-log in ``dv/model/test_drsd_pair_figures.py::test_pair_ber_targets``, one item per point for both targets, and takes the points where max-log is worse than MMSE from a list in that file.
``test_maxlog_against_mmse_is_the_listed_one`` measures that list again, at QPSK and 16-QAM in every run and at 64-QAM only with ``GMD_LONG=1``, where its six items took 35 minutes with two workers on a shared machine.

Iterative detection and decoding
--------------------------------

The IDD tests close the loop between the block and a testbench LDPC decoder, so that the priors of a second pass are the ones a receiver would feed back.
The code, the decoder and the loop are in ``dv/model/gmd_model/ldpc.py``.

Code and decoder
~~~~~~~~~~~~~~~~

* The code is a (3,6)-regular LDPC code of length 2,016 from Gallager's construction on a fixed seed. A 4-cycle is broken by swapping one of its columns within its band until none is left.
* Two of the 1,008 checks are dependent, so a codeword carries 1,010 message bits (rate 0.501). The encoder is systematic, with the parity bits from a GF(2) row reduction made once per process.
* The decoder is flooding sum-product over at most 50 iterations, stopping a word at its first clean syndrome. It returns the a posteriori LLRs, the extrinsic LLRs and the hard decisions.

Frames
~~~~~~

A point sends 32 codewords in one packet of 168 subcarriers on a rho 0.7 channel, at as many symbols as the bits fill (12 and 8 at 8x8 with 16-QAM and 64-QAM, 24 and 16 at 4x4).
One random interleaver per packet spreads the coded bits of all codewords over the record positions (symbol, subcarrier, then the record's LLR order), so every codeword sees many subcarriers.
The bits are mapped with the block's own constellations and bit order, and the channel, noise and port scaling follow the model's packet generator.
The LLR scale is 2.0 (32 in U4.4), so the 8-bit LLRs and priors resolve 0.5 in natural units and saturate at 63.5.

Each point runs two passes:

1. The first pass has ``KEEP`` and no priors, and its LLRs are decoded in natural units, L / (ls / 16).
2. The priors are the decoder's extrinsic LLRs after 4 iterations, weighted by 0.5 and quantized as round(L ls / 16) saturated to +-127.
3. The second pass is a repass of the chain with ``PRIOR``, and its extrinsic LLRs are decoded again.

Coded BER counts the message bits in error, and BLER the codewords with any message bit in error.

Feedback weight
~~~~~~~~~~~~~~~

Fed back as they are, the extrinsic LLRs of a word that fails after 50 iterations are large and often wrong, and DRSD with those priors made more errors than without them.
We therefore tried shorter decodings and weights on DRSD 4x4 before the MMSE model took priors, at 16-QAM (17 to 18 dB) and 64-QAM (24 dB), with 32 codewords on a seed of their own.
The table gives the second-pass coded BER for each number of decoder iterations and weight.

.. list-table::
   :header-rows: 1

   * - point, first-pass BER
     - 50, 1
     - 10, 1
     - 3, 0.5
     - 4, 0.5
     - 4, 0.35
   * - 16-QAM 17 dB, 9.8e-2
     - 1.18e-1
     - 1.07e-1
     - 2.14e-2
     - not run
     - not run
   * - 16-QAM 17.5 dB, 6.6e-2
     - not run
     - not run
     - 2.26e-3
     - 1.76e-3
     - 0
   * - 16-QAM 18 dB, 2.9e-2
     - 5.00e-2
     - 2.97e-2
     - 0
     - not run
     - not run
   * - 64-QAM 24 dB, 1.1e-1
     - not run
     - not run
     - 1.72e-2
     - 1.22e-2
     - 3.87e-3

A weight of 0.35 did better at the two points where it was run, and 2 to 5 iterations at weight 0.5 were close to each other.
We kept 4 iterations and 0.5 rather than tune the testbench to two points, and the MMSE points were not used in the choice.

SNR choice
~~~~~~~~~~

The SNR of each point was fixed on the bit-true model before any RTL run.
We swept the first pass on a 0.5 dB grid and took the SNR whose coded BER lies between 10^-3 and 10^-1 and is nearest 10^-2 on a log scale.
The waterfall of a 2,016-bit code is steep, and the range spans only 1.5 to 2 dB of SNR.

.. list-table::
   :header-rows: 1

   * - point
     - first-pass coded BER by SNR
     - chosen
   * - MMSE 8x8 16-QAM
     - 20.5 dB 5.09e-2, 21 dB 1.70e-2, 21.5 dB 4.58e-3, 22 dB 2.35e-3, 22.5 dB 0
     - 21.0 dB
   * - MMSE 8x8 64-QAM
     - 27.5 dB 5.38e-2, 28 dB 2.02e-2, 28.5 dB 3.09e-4, 29 dB 0
     - 28.0 dB
   * - MMSE 4x4 16-QAM
     - 18.5 dB 6.52e-2, 19 dB 2.68e-2, 19.5 dB 9.10e-3, 20 dB 0
     - 19.5 dB
   * - MMSE 4x4 64-QAM
     - 25.5 dB 3.26e-2, 26 dB 4.49e-3, 26.5 dB 5.57e-4, 27 dB 0
     - 26.0 dB
   * - DRSD 4x4 16-QAM
     - 18 dB 5.06e-2, 18.5 dB 1.54e-2, 19 dB 0
     - 18.5 dB
   * - DRSD 4x4 64-QAM
     - 25.5 dB 2.45e-2, 26 dB 9.93e-3, 26.5 dB 0
     - 26.0 dB
   * - DRSD pair 4x4 16-QAM
     - 15.5 dB 1.19e-1, 16 dB 9.05e-2, 16.5 dB 2.86e-2, 17 dB 1.33e-3, 17.5 dB 0
     - 16.5 dB
   * - DRSD pair 4x4 64-QAM
     - 23 dB 1.02e-1, 23.5 dB 6.35e-2, 24 dB 2.48e-2, 24.5 dB 3.93e-3, 25 dB 0
     - 24.0 dB

The sweep is printed by ``cd dv/model && python3 test_ldpc.py`` (2 dB either side of each fixed SNR, about a minute).
The pair points were swept with the pairing rule of the DRSD pair section (the strongest stream with the weakest, the stronger one enumerated first). Pair mode reaches the range 2 dB below one-stream DRSD, so the points differ from those of the other form.
A change of the bit-true model can move these BERs, so the sweep must be run again after one and the table updated.

Results on the model
~~~~~~~~~~~~~~~~~~~~

``make test`` (``dv/model/test_ldpc.py``) runs the loop at each point and asserts that the first-pass BER is in range and that the second pass makes fewer coded bit errors.
DRSD runs in both builds with the same results.

.. list-table::
   :header-rows: 1

   * - point
     - first pass BER, BLER
     - second pass BER, BLER
   * - MMSE 8x8 16-QAM 21.0 dB
     - 1.70e-2, 8 of 32
     - 0, 0
   * - MMSE 8x8 64-QAM 28.0 dB
     - 2.02e-2, 9 of 32
     - 2.10e-3, 1 of 32
   * - MMSE 4x4 16-QAM 19.5 dB
     - 9.10e-3, 5 of 32
     - 0, 0
   * - MMSE 4x4 64-QAM 26.0 dB
     - 4.49e-3, 2 of 32
     - 1.89e-3, 1 of 32
   * - DRSD 4x4 16-QAM 18.5 dB
     - 1.54e-2, 8 of 32
     - 0, 0
   * - DRSD 4x4 64-QAM 26.0 dB
     - 9.93e-3, 5 of 32
     - 0, 0
   * - DRSD pair 4x4 16-QAM 16.5 dB
     - 2.86e-2, 13 of 32
     - 0, 0
   * - DRSD pair 4x4 64-QAM 24.0 dB
     - 2.48e-2, 11 of 32
     - 0, 0

With 32 codewords a point counts at most 32,320 message bits, so a second-pass BER of 0 only bounds it below about 10^-4.
