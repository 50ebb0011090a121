+define+PPK_REDUCED
-f rtl/ppk.f
