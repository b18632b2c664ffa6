Picture and motion-field formats
--------------------------------

Pictures are written in the job's luma and chroma buffers with the job's pitch, a multiple of 64 bytes. The
conformance window is not applied: the whole coded picture is written.

======== ================================================================================================
format   layout
======== ================================================================================================
NV12     8-bit luma and chroma. Luma sample (x, y) at luma_base + y x pitch + x. Chroma row y of the
         interleaved plane at chroma_base + y x pitch, with Cb of column x at byte 2x and Cr at byte 2x + 1.
P010     when either bit depth exceeds 8. Each sample is 16 bits, little-endian, with the value in the upper
         bits (a 10-bit sample shifted left by 6, an 8-bit one by 8). Luma (x, y) at luma_base + y x pitch
         + 2x. Cb of chroma column x is at chroma_base + y x pitch + 4x and Cr at 4x + 2.
======== ================================================================================================

Every picture is also written as a tiled reference copy, from which the decoder reads all reference samples.
Its samples are stored as in the output picture (one byte each for NV12, 16 bits MSB-aligned for P010), in two
planes: luma, and the interleaved CbCr rows of the chroma plane. Each plane is cut into tiles of 8 rows by 32
bytes, so a tile holds one 32-byte bus beat of each of its rows. Tile (tx, ty) holds bytes 32 tx to 32 tx + 31
of rows 8 ty to 8 ty + 7 of its plane, and its 256 bytes are contiguous, row by row.

============ ===============================================================================================
plane        byte b of row y of the plane (b counted from the row's start in the output layout above)
============ ===============================================================================================
luma         ref_base + 8 x pitch x floor(y / 8) + 256 x floor(b / 32) + 32 x (y mod 8) + (b mod 32)
CbCr         ref_base + ref_luma_size + the same offset, with y the chroma row
============ ===============================================================================================

A row of tiles therefore takes 8 x pitch bytes, and one aligned 8-beat burst reads one tile. ref_base must be
256-byte aligned and ref_luma_size a multiple of 256. The luma plane needs 8 x pitch x ceil(H / 8) bytes and the
CbCr plane 8 x pitch x ceil(H / 16) bytes for a picture of height H. Bytes of a tile that lie outside the
picture are not written and are never used as samples.

The motion field holds one 16-byte entry per 16x16 luma block: mf_entry_t of the stream formats in its low
84 bits, little-endian, the rest zero. Row y16 of the picture's 16x16 grid starts at
mf_base + y16 x 64 x ceil(width / 64), and the entry of column x16 at 16 x x16 bytes into the row, so a picture
of width W and height H needs 64 x ceil(W / 64) x ceil(H / 16) bytes. The job's buffers must be 64-byte aligned.

================ ====== ===================================================================================
mf_entry_t field bits   meaning
================ ====== ===================================================================================
mv_l1            31:0   list 1 motion vector, x in the low half, quarter samples
mv_l0            63:32  list 0 motion vector
poc_diff_l1      71:64  POC of the picture minus POC of its list 1 reference, clipped to -128..127
poc_diff_l0      79:72  the same for list 0
long_term_l1     80     the list 1 reference is a long-term picture
long_term_l0     81
pred_l1          82     list 1 is used
pred_l0          83     list 0 is used (an intra or concealed block has neither)
================ ====== ===================================================================================
