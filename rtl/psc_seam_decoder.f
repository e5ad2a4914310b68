// Seam decoder: decode core, row reader, seam decoder, checker
-F psc_decode_core.f
psc_seam_reader.sv
psc_seam_decoder.sv
psc_seam_reader_checker.sv
