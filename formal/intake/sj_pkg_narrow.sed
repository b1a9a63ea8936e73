# Narrow byte counts for the intake proof. A unit of up to 2^11 bytes and a
# block index of 7 bits keep the package's ratio (16 * j fits the unit size
# field with one bit to spare), and the I/O end sum still fits IoBytesW + 1.
s/BlockIdxW = 20;/BlockIdxW = 7;/
s/IoBytesW = 32;/IoBytesW = 12;/
s/UnitBytesW = 25;/UnitBytesW = 12;/
