.. ============================================================================
.. ldpc_code.rst : LDPC code and GF(2^16) tables
.. ============================================================================

============================
Azumaya-RDC LDPC Code Tables
============================

1. Code
=======

The LDPC code is a quasi-cyclic code of length 37,120 with 33,024
information bits. Its parity-check matrix has 16 block rows and 145 block
columns of 256 x 256 circulant permutation matrices. Block columns 0 to 128
carry information and block columns 129 to 144 carry parity. Every block
column has exactly four circulants, in four layers of which no two are
consecutive, layer 15 and layer 0 counting as consecutive. The block rows
are the decoder's layers, and the circulants of each layer are listed in
the order the decoder reads them.

The code is designed by a generator that searches the layer sets and shifts
with a fixed seed, proves the properties below on the lifted matrix, and
writes the SystemVerilog package ``azr_ldpc_code_pkg`` and the C header of
the reference model. Both outputs are generated and are never edited.

2. Properties
=============

The generator checks the properties in the following table and stops with
an error if any of them fails. The figures are those printed by
``make gen``.

============================================ =======================================
Property                                     Value
============================================ =======================================
Circulants                                   580
Layer sizes                                  38 in layers 0 and 8, 36 in the others
Clocks per iteration, two circulants a clock 290
Clocks per iteration, one circulant a clock  580
4-cycles in the lifted Tanner graph          0
6-cycles in the lifted Tanner graph          0
Girth                                        at least 8
Rank of H over GF(2)                         4,095
Rank of the 4,096 parity columns             4,095
Free parity position (``FREE_PARITY_POS``)   33,535
============================================ =======================================

The cycles are counted on the lifted graph of 37,120 variable nodes and
4,096 check nodes, from the number of variables that each pair of checks
shares. The counter is first run on the same layer sets with random shifts,
where it must agree with the count predicted from the shift sums of the base
graph's short cycles (4,352 and 191,488 cycles).

Every column has even weight, so the rows of H sum to zero and the rank
cannot exceed 4,095. The parity columns reach that rank alone, so H has rank
4,095 as well. The parity columns have a one-dimensional null space, whose
vector has weight 512. ``FREE_PARITY_POS`` lies in its support, so the other
4,095 parity columns are independent. The encoder sets that position to zero
and solves the remaining parity bits uniquely. The generator encodes a
random word this way and checks that every parity check is satisfied.

3. Layer order
==============

Within layer l, the circulants whose block column also appears in layer
l + 2 are read first and those whose block column also appears in layer
l - 2 are read last. A block column found in both is placed in the middle of
the layer. This lets the write-back of layer l finish before layer l + 2
reads a shared column in most cases.

The following table gives the resulting margins. The slack of a shared
column is the number of clocks from its write-back slot in layer l, counted
as if the write-back started when the layer's last read ends, to its read
slot in layer l + 2. A write-back pipeline shorter than the slack causes no
stall on that column.

============================================ ============ ============
Quantity                                     Large build  Small build
============================================ ============ ============
Block columns shared by layers l and l + 2   160          160
Read earlier in layer l + 2 than in layer l  4            4
Least slack                                  16 clk       33 clk
Median slack                                 31 clk       62 clk
============================================ ============ ============

Of the 160 shared columns, 54 also appear in layer l - 2 or layer l + 4, so
the rule cannot place them at the preferred end of both layers.

4. Package contents
===================

The package ``azr_ldpc_code_pkg`` contains the constants in the following
table. The C header holds the same tables with the prefix ``azr_ldpc_``.

================== ============ ===========================================
Constant           Type         Contents
================== ============ ===========================================
NUM_LAYERS         int          16
NUM_CIRC           int          580
NUM_COLS           int          145
MAX_LAYER_SIZE     int          38
FREE_PARITY_POS    int          Codeword position the encoder sets to zero
LAYER_SIZE[16]     int          Circulants in each layer
LAYER_START[16]    int          Index of each layer's first circulant
CIRC_COL[580]      int          Block column of each circulant, 0 to 144
CIRC_SHIFT[580]    int          Shift of each circulant, 0 to 255
COL_LAYERS[145][4] int          Layers of each block column, ascending
COL_CIRC[145][4]   int          Flat index of each of those circulants
================== ============ ===========================================

The flat list runs from layer 0 to layer 15, each layer in read order. A
circulant with shift s in block row r and block column c places a one in
row 256 r + i and column 256 c + ((i + s) mod 256) for i = 0 to 255.

5. GF(2^16) tables
==================

The package ``azr_gf_pkg`` is generated in the same way for the BCH code. It
holds the field polynomial, the minimal polynomials m1 and m3, the BCH
generator m1 m3 of degree 32, the lane weights and constant multipliers of
a syndrome unit that takes one block column per clock, the multiplier for
the 256th power, and the two discrete logarithm tables with their index
functions. The generator checks primitivity, the generator polynomial, the
column-serial syndromes against direct sums over random and encoded words,
and the logarithm of every nonzero element.

A constant multiplier is a 16 x 16 matrix stored as 16 columns, column k
being the product of x^k and the constant. The order-255 table is indexed by
8 bits of u = x^257. No set of up to 12 bits separates the order-257
subgroup, so the order-257 table is indexed by the same 8 bits of
t = v + v^256 (v = x^255), which v shares with its inverse, and by the bit
of v at the lowest set bit of t, which differs between the two.

6. Regeneration
===============

The tables are rebuilt by ``make gen``, which runs the following commands
from the repository root and needs Python 3 with numpy and a C++17
compiler.

.. code-block:: sh

   python3 scripts/azr_gen_ldpc.py
   python3 scripts/azr_gen_gf.py

The LDPC generator finishes in about 20 s and the GF generator in about
10 s. Both exit with a nonzero status when a check fails, and ``make
gen-check`` fails when the committed tables differ from a fresh run.
