SECDED codes
============

This page is written by ``rtl/gen/lrp_ecc_gen.py`` and holds the same tables as ``rtl/lrp_ecc_pkg.sv``. The code,
its encode and decode and the classes that use each width are described in ecc.rst. Check bit i of a code word
covers the data bits set in its data mask, and its inversion bit is XORed into it after the parity. Data bit j is
covered by the check bits of its column.

25 data bits
------------

The code word has 31 bits, and the inversion mask is 6'b011110. The code word of zero data is 31'h3c000000. An
all-zero code word has syndrome 6'b011110 and decodes as uncorrectable. An all-one code word has syndrome
6'b100000, the column of check bit 5, and decodes as corrected with its data bits as read.

.. list-table::
   :header-rows: 1

   * - Check bit
     - Data mask
     - Weight
     - Inversion bit
   * - 0
     - 25'h1f55555
     - 15
     - 0
   * - 1
     - 25'h0faaa55
     - 14
     - 1
   * - 2
     - 25'h17a95a9
     - 14
     - 1
   * - 3
     - 25'h1b969a6
     - 14
     - 1
   * - 4
     - 25'h1d6669a
     - 14
     - 1
   * - 5
     - 25'h1e59a6a
     - 14
     - 0

.. list-table::
   :header-rows: 1

   * - Data bit
     - Column (check bits r-1 to 0)
   * - 0
     - 6'b000111
   * - 1
     - 6'b111000
   * - 2
     - 6'b001011
   * - 3
     - 6'b110100
   * - 4
     - 6'b010011
   * - 5
     - 6'b101100
   * - 6
     - 6'b100011
   * - 7
     - 6'b011100
   * - 8
     - 6'b001101
   * - 9
     - 6'b110010
   * - 10
     - 6'b010101
   * - 11
     - 6'b101010
   * - 12
     - 6'b100101
   * - 13
     - 6'b011010
   * - 14
     - 6'b011001
   * - 15
     - 6'b100110
   * - 16
     - 6'b101001
   * - 17
     - 6'b010110
   * - 18
     - 6'b110001
   * - 19
     - 6'b001110
   * - 20
     - 6'b011111
   * - 21
     - 6'b101111
   * - 22
     - 6'b110111
   * - 23
     - 6'b111011
   * - 24
     - 6'b111101

21 data bits
------------

The code word has 27 bits, and the inversion mask is 6'b001111. The code word of zero data is 27'h1e00000. An
all-zero code word has syndrome 6'b001111 and decodes as uncorrectable. An all-one code word has syndrome 6'b101111
and decodes as uncorrectable.

.. list-table::
   :header-rows: 1

   * - Check bit
     - Data mask
     - Weight
     - Inversion bit
   * - 0
     - 21'h155555
     - 11
     - 1
   * - 1
     - 21'h1aaa55
     - 11
     - 1
   * - 2
     - 21'h1a95a9
     - 11
     - 1
   * - 3
     - 21'h1969a6
     - 11
     - 1
   * - 4
     - 21'h16669a
     - 11
     - 0
   * - 5
     - 21'h059a6a
     - 10
     - 0

.. list-table::
   :header-rows: 1

   * - Data bit
     - Column (check bits r-1 to 0)
   * - 0
     - 6'b000111
   * - 1
     - 6'b111000
   * - 2
     - 6'b001011
   * - 3
     - 6'b110100
   * - 4
     - 6'b010011
   * - 5
     - 6'b101100
   * - 6
     - 6'b100011
   * - 7
     - 6'b011100
   * - 8
     - 6'b001101
   * - 9
     - 6'b110010
   * - 10
     - 6'b010101
   * - 11
     - 6'b101010
   * - 12
     - 6'b100101
   * - 13
     - 6'b011010
   * - 14
     - 6'b011001
   * - 15
     - 6'b100110
   * - 16
     - 6'b101001
   * - 17
     - 6'b010110
   * - 18
     - 6'b110001
   * - 19
     - 6'b001110
   * - 20
     - 6'b011111

32 data bits
------------

The code word has 39 bits, and the inversion mask is 7'b0100001. The code word of zero data is 39'h2100000000. An
all-zero code word has syndrome 7'b0100001 and decodes as uncorrectable. An all-one code word has syndrome
7'b0111110 and decodes as uncorrectable.

.. list-table::
   :header-rows: 1

   * - Check bit
     - Data mask
     - Weight
     - Inversion bit
   * - 0
     - 32'h8ca53295
     - 14
     - 1
   * - 1
     - 32'h53294ca5
     - 14
     - 0
   * - 2
     - 32'h64ca5329
     - 14
     - 0
   * - 3
     - 32'h995294aa
     - 14
     - 0
   * - 4
     - 32'ha62ca54a
     - 14
     - 0
   * - 5
     - 32'h49932952
     - 13
     - 1
   * - 6
     - 32'h3254ca54
     - 13
     - 0

.. list-table::
   :header-rows: 1

   * - Data bit
     - Column (check bits r-1 to 0)
   * - 0
     - 7'b0000111
   * - 1
     - 7'b0111000
   * - 2
     - 7'b1000011
   * - 3
     - 7'b0011100
   * - 4
     - 7'b1100001
   * - 5
     - 7'b0001110
   * - 6
     - 7'b1110000
   * - 7
     - 7'b0001011
   * - 8
     - 7'b0110100
   * - 9
     - 7'b1000101
   * - 10
     - 7'b0011010
   * - 11
     - 7'b1100010
   * - 12
     - 7'b0001101
   * - 13
     - 7'b0110001
   * - 14
     - 7'b1000110
   * - 15
     - 7'b1011000
   * - 16
     - 7'b0100011
   * - 17
     - 7'b0101100
   * - 18
     - 7'b1010001
   * - 19
     - 7'b0010110
   * - 20
     - 7'b1101000
   * - 21
     - 7'b0010011
   * - 22
     - 7'b1001100
   * - 23
     - 7'b0100101
   * - 24
     - 7'b0101010
   * - 25
     - 7'b1010010
   * - 26
     - 7'b0010101
   * - 27
     - 7'b0101001
   * - 28
     - 7'b1001010
   * - 29
     - 7'b1010100
   * - 30
     - 7'b0100110
   * - 31
     - 7'b0011001
