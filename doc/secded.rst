SECDED guide
============

Every stored word that must survive an upset is protected by a Hsiao single-error-correcting,
double-error-detecting code. The encoder ``fsy_secded_enc`` and the decoder ``fsy_secded_dec`` build the code
for any data width up to 128 bits from the ``DATA_W`` parameter, so the tables (32 bits) and the wider words
(64 bits) share one construction.

Code
----

A code with ``DATA_W`` data bits has ``CHECK_W`` check bits, the smallest r for which
2\ :sup:`r-1` - r is at least ``DATA_W``. That gives a (39,32) code for 32 data bits and a (72,64) code for 64
data bits. A stored codeword is ``{check, data}``, with the check bits in the high bits. Bit i of the
codeword is data bit i below ``DATA_W`` and check bit i - ``DATA_W`` above it.

Each data bit j has a column c\ :sub:`j`, an r-bit value in which bit i set means that check bit i covers
data bit j. Check bit i is the XOR of all data bits whose column has bit i set, and its own column is the unit
value 2\ :sup:`i`. The columns are chosen in order of j, starting from 0, while you keep a weight for every
check bit that counts the columns chosen so far in which that bit is set (all weights start at zero). For data
bit j you consider the values not yet used whose number of set bits equals the current column weight, which
starts at 3 and rises by 2 whenever no unused value of that weight is left. You take the value with the
smallest sum of check-bit weights over its set bits, and the numerically lowest value on a tie. You then add
one to the weight of every check bit set in that value. The construction runs at elaboration in
``fsy_secded_pkg``.

The first columns and a few codewords, for checking a model:

.. list-table::
   :header-rows: 1

   * - Code
     - c\ :sub:`0` to c\ :sub:`7`
     - Data
     - Check bits
   * - (39,32)
     - 0x07 0x38 0x43 0x1c 0x61 0x0e 0x70 0x0b
     - 0x00000001, 0xffffffff, 0x89abcdef
     - 0x07, 0x60, 0x72
   * - (72,64)
     - 0x07 0x38 0xc1 0x0e 0x70 0x83 0x1c 0xe0
     - 0x0000000000000001, 0xffffffffffffffff, 0x0123456789abcdef
     - 0x07, 0x00, 0x6f

Decoding
--------

The decoder recomputes the check bits from the data it reads and XORs them with the stored check bits to form
the syndrome. It is combinational, so you place registers around it where timing needs them.

.. list-table::
   :header-rows: 1

   * - Syndrome
     - ``data_o``
     - ``single_o``
     - ``double_o``
   * - Zero
     - ``data_i``
     - 0
     - 0
   * - Equal to c\ :sub:`j`
     - ``data_i`` with bit j inverted
     - 1
     - 0
   * - A single set bit (check bit error)
     - ``data_i``
     - 1
     - 0
   * - Any other value
     - ``data_i``
     - 0
     - 1

Every two-bit error gives an even-weight syndrome and is flagged in ``double_o``. Some errors of three or more
bits also raise ``double_o``, and others look like a single-bit error and are miscorrected.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Port
     - Width
     - Meaning
   * - ``fsy_secded_enc``
     - ``data_i``
     - ``DATA_W``
     - Data to store
   * - ``fsy_secded_enc``
     - ``check_o``
     - ``CHECK_W``
     - Check bits to store above the data
   * - ``fsy_secded_dec``
     - ``data_i``
     - ``DATA_W``
     - Data as read
   * - ``fsy_secded_dec``
     - ``check_i``
     - ``CHECK_W``
     - Check bits as read
   * - ``fsy_secded_dec``
     - ``data_o``
     - ``DATA_W``
     - Corrected data
   * - ``fsy_secded_dec``
     - ``single_o``
     - 1
     - A single-bit error was corrected, in the data or in the check bits
   * - ``fsy_secded_dec``
     - ``double_o``
     - 1
     - An uncorrectable error was found
