Codec
=====

The codec is two modules. ``ldr_enc`` turns a 64-bit word into its four 32-bit shares
and is purely combinational. ``ldr_dec`` takes the four released shares of one slot and
an erasure mask, and returns the word, a status per codeword, the corrected channel and
the syndromes. Both work on the four codewords of a word in parallel and use constant
multipliers only. The code and the share layout are those of the specification (section
"The (4,2) code"), which follows *A Fault-Tolerant Shared Memory System Architecture for
a Byzantine Resilient Computer* (B. P. Butler, MIT, 1989), section 3.3.

Arithmetic
----------

Symbols are bytes of GF(2^8) with primitive polynomial x^8 + x^4 + x^3 + x^2 + 1.
Codeword symbol ``k`` is the coefficient of x^(3-k), so its locator is
``X_k = alpha^(3-k)``. A codeword satisfies ``c(alpha) = c(alpha^2) = 0``.

``ldr_gf_pkg`` computes every constant at elaboration (``gf_mul``, ``gf_inv`` and the
generator and pair coefficients) and turns each into an 8x8 bit matrix. In logic a
constant product is one XOR tree per output bit (``gf_apply``). Nothing searches a table
at run time.

Encoder
-------

Symbols 0 and 1 are the message bytes. Symbols 2 and 3 are ``G[k][0]*m0 ^ G[k][1]*m1``
with constant generator coefficients (``0x1c``, ``0x06`` for symbol 2 and ``0x30``,
``0x08`` for symbol 3). ``share_o`` selects the share of ``channel_id_i`` from
``shares_o``. Worked vectors, from galois:

.. list-table::
   :header-rows: 1

   * - word
     - share 0
     - share 1
     - share 2
     - share 3
   * - ``0000000000000000``
     - ``00000000``
     - ``00000000``
     - ``00000000``
     - ``00000000``
   * - ``ffffffffffffffff``
     - ``ffffffff``
     - ``ffffffff``
     - ``03030303``
     - ``76767676``
   * - ``0123456789abcdef``
     - ``2367abef``
     - ``014589cd``
     - ``8523d472``
     - ``16509adc``
   * - ``8000000000000001``
     - ``00000001``
     - ``80000000``
     - ``2700001c``
     - ``74000030``

Decoder pipeline
----------------

``dec`` is presented in slot X and ``res`` is valid in slot X+2. The registers after
stage 1 and stage 2 load only when ``tbase.active`` is high, so slack cycles hold the
pipeline. Stage 3 is combinational from the second register, and the consumer registers
it. ``valid``, ``kind``, ``tx_slot`` and ``erase`` pass through unchanged. Reset clears
the two valid registers only.

.. list-table::
   :header-rows: 1

   * - stage
     - logic
   * - 1
     - erased symbols forced to zero, syndromes ``S1 = r(alpha)`` and ``S2 = r(alpha^2)``
       (XOR of four constant products), erasure count and mode
   * - 2
     - per position ``k`` the test ``S2 == S1 * X_k``, the magnitude ``S1 / X_k``, the
       two-erasure values ``S1 * a + S2 * b`` for each pair, status and corrected message
   * - 3
     - zero the word when any codeword is uncorrectable

Only the message positions need a correction value, because only they reach
``res.data``. The location test for position ``k`` and the one-erasure rebuild of
position ``k`` use the same constants, so random mode and erasure mode share stage 2.

Decoding rules
--------------

The mode comes from the number of erased channels and applies to all four codewords.

.. list-table::
   :header-rows: 1

   * - erasures
     - status
     - rule
   * - 0
     - ``CwClean``
     - ``S1 = S2 = 0``
   * - 0
     - ``CwCorrected``
     - ``S2 = S1 * X_k`` for one ``k`` (``S1`` nonzero), the symbol ``k`` is corrected by
       ``S1 / X_k`` and ``bad_chan`` is ``k``
   * - 0
     - ``CwUncorr``
     - any other syndrome
   * - 1 (channel e)
     - ``CwErased``
     - ``S2 = S1 * X_e``, the symbol is rebuilt as ``S1 / X_e``
   * - 1 (channel e)
     - ``CwUncorr``
     - otherwise, so any error on one of the three live symbols is flagged
   * - 2
     - ``CwErased``
     - both symbols are rebuilt from the two survivors, with no check left
   * - 3 or 4
     - ``CwUncorr``
     - always

``res.data`` is zero when any codeword is ``CwUncorr``. ``bad_chan`` is zero unless the
status is ``CwCorrected``. With one erasure and one further error at position ``f`` the
check term is ``S2 + S1 * X_e = w * X_f * (X_f + X_e)``, which is never zero, so the
error is always detected. Two further errors can still pass, as for any distance-3 code.

``res.syndrome[j]`` is ``{S2, S1}`` of codeword ``j``, computed with erased symbols set
to zero. In random mode it is zero for a codeword and names the bad channel through
``S2 / S1 = X_k``.

Verification
------------

``dv/scripts/rs_vectors.py`` builds the code with galois
(``ReedSolomon(255, 253, field=GF(2**8))`` shortened to two message symbols) and writes
two files under ``dv/tests/cases``. Both are committed, and the first line of each names
the script.

* ``rs_enc_table.hex`` holds ``T[k][p][v]`` at index ``(k*2+p)*256+v``, so symbol ``k``
  of a codeword is ``T[k][0][m0] ^ T[k][1][m1]``. Other testbenches use it as their
  encoder.
* ``rs_vectors.txt`` holds 260 encoded words and 1,536 decode cases (clean, single
  errors, double errors, one erasure with and without a further error, two erasures with
  and without a further error, three erasures) with galois' result and the syndromes.
  Erased shares in these cases hold random values, which the decoder must ignore.

The testbench (``make test-codec``) checks the encoder against the vectors and against
the table on 4,096 random words. It then drives the decoder with the galois cases, every
single-symbol error (four codewords, four channels, error values 1 to 255, with random
single errors in the other codewords) and every one of the 16 erasure masks on 32 words,
clean and with one further error on a live symbol. Expected values come from the original
word, the injected error and the galois table, never from the design. For two erasures
with a further error the expected word is looked up in a table built from galois'
encoder. About one cycle in seven is a slack cycle, mostly in runs of up to two with
an occasional longer stop, and the inputs carry garbage in those cycles. The testbench checks that every
result appears exactly two slots after its input, that results hold through slack and
that a reset in mid-stream clears ``valid``.

``rtl/chk/ldr_codec_chk.sv`` is bound into ``ldr_dec``. It carries the inputs two slots
and rebuilds each codeword from every pair of live symbols through the inverse of a 2x2
generator submatrix, which does not use the syndromes. It also evaluates the received
word at ``alpha`` and ``alpha^2`` by Horner's rule, shifting by ``x`` instead of using
the locator constants. Its concurrent assertions are listed below. The last five are
also written as one-expression assertions under ``FORMAL`` (``f_zero`` for
``a_zero_data``, otherwise ``f_`` in place of ``a_``) and are proved with the harness.

.. list-table::
   :header-rows: 1

   * - assertion
     - rule
   * - ``a_random_correct``
     - with no erasure, every codeword and the word follow the reference decode
   * - ``a_erasure_rebuild``
     - with one erasure and consistent live symbols, every codeword is ``CwErased`` and
       the word is the rebuilt one
   * - ``a_erasure_flag``
     - with one erasure and a codeword whose live symbols disagree, some codeword is
       ``CwUncorr`` and the word is zero
   * - ``a_decode``
     - every status, every ``bad_chan`` and the word follow the reference decode, for any
       erasure mask
   * - ``a_syndrome``
     - ``res.syndrome`` is ``{S2, S1}`` of the received word with erased symbols as zero
   * - ``a_zero_data``
     - the word is zero whenever a codeword is ``CwUncorr``
   * - ``a_pass``
     - ``valid``, ``kind``, ``tx_slot`` and ``erase`` appear two slots later
   * - ``a_hold``
     - the result holds through slack cycles
   * - ``a_reset_valid``
     - ``res.valid`` is low in the cycle after reset

Proofs
------

The proofs (``make formal-codec``) run SymbiYosys with smtbmc and bitwuzla on
``dv/codec/ldr_codec_formal.sv``, which feeds ``ldr_dec`` from ``ldr_enc``. In both
tasks all 64 data bits are free and the four codewords are checked together, each with
its own free error. ``valid``, ``kind``, ``tx_slot`` and slack cycles are free as well,
and a slack run can have any length. A result is compared with the inputs of the slot
two active cycles earlier, which the harness holds beside the pipeline.

.. list-table::
   :header-rows: 1

   * - task
     - stimulus
     - properties
   * - ``random``
     - no erasure, every codeword with a free error channel and a free error value (zero
       means no error)
     - ``p_random``, ``f_syndrome``, ``f_zero``, ``f_pass``, ``f_hold``,
       ``f_reset_valid``
   * - ``erasure``
     - one free erased channel with free contents, every codeword with a free error on
       one of the three live channels
     - ``p_erasure``, ``f_syndrome``, ``f_zero``, ``f_pass``, ``f_hold``,
       ``f_reset_valid``

``p_random`` requires the word to be the data. A codeword with an error must be
``CwCorrected`` with ``bad_chan`` naming its channel, and one without must be
``CwClean`` with ``bad_chan`` zero. ``p_erasure`` requires a codeword with an error to
be ``CwUncorr`` and one without to be ``CwErased``, with ``bad_chan`` zero. The word
must be zero when any codeword has an error and the data otherwise, so an erased symbol
is rebuilt and a further error is never returned as data. These are the rules of
``a_random_correct``, ``a_erasure_rebuild`` and ``a_erasure_flag``, stated from the
injected error instead of the received word.

Both tasks are proved by k-induction at depth 5, so the results are unbounded. Yosys
checks a clocked assertion one step after the values it samples, so depth 5 is the
least that lets the base case reach the first result after reset (reset, two active
slots, result). The induction closes over three steps.

We could not get the solver to cancel the codeword out of the syndrome and decode in
the same step. Without help, a proof of one codeword (the other three free but not
checked) took about three minutes by k-induction. The harness therefore asserts a lemma on the stage 1 registers
(``p_stage1``). After each active slot, ``erase_q1``, ``mode_q1``, ``synd1_q1``,
``synd2_q1`` and ``message_q1`` must equal the values for the error pattern alone, which
the harness rebuilds from the held inputs with a second encoder. The decoder reads an
erased symbol as zero, which is the same as adding the codeword symbol as an error, so
the pattern holds the codeword symbol at an erased position. The lemma is a linear
identity and is quick to prove, and once it is assumed in the earlier steps the result
depends on the error alone. Two further lemmas (``p_checker`` and ``p_checker_filled``)
tie the checker's copy of the inputs and its fill count to the decoder and the held
inputs, so that the checker's rules are inductive. Note that the lemmas name internal
registers of ``ldr_dec`` and of the checker, so a renamed register must be followed in
the harness.

To confirm that the proofs can fail, hand-made faults in ``ldr_dec`` were run against
them: the ``bad_chan`` bits swapped in codeword 3 only, one wrong magnitude bit in
codeword 2 only, the erasure match without the erase mask, a missing zero word and the
two syndromes swapped in ``res.syndrome``. Each one failed ``random`` or ``erasure``
with a counterexample from reset.

The decode rules of the checker (``a_random_correct``, ``a_erasure_rebuild``,
``a_erasure_flag`` and ``a_decode``) are checked in simulation only. A task that left
every share and the erasure mask free and proved them against the reference decode did
not finish, even with the lemma above, because the reference must cancel the codeword
in the same step as the comparison. It was removed. A task for two or more erasures
with no error, built on the same lemma, did not finish its induction step within six
minutes and is not run either. Two erasures, three or four erasures and double errors
are therefore covered by the testbench and not by a proof.

.. list-table::
   :header-rows: 1

   * - check
     - what was run
     - result
   * - ``test-codec``
     - encoder vectors, 6,640 decode cases with slack and one reset, bound checker on
     - pass, about 75 s
   * - ``formal-codec`` ``random``
     - k-induction, depth 5, unbounded
     - pass, about 3 minutes
   * - ``formal-codec`` ``erasure``
     - k-induction, depth 5, unbounded
     - pass, about 3.5 minutes
   * - ``lint-codec``
     - Verilator ``-Wall`` and slang on the codec with its checker
     - pass

The two tasks run in parallel, and ``make -j2 formal-codec`` took about 3.5 minutes on
a shared machine. With the syndrome rule left out, the same run took under two minutes.
Not run: timing of the decoder stages in the ASAP7 flow.
