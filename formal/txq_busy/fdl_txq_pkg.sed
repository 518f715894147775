# Stores of 32 headers, 16 non-posted headers and 32 payload lines
s/parameter int unsigned PC_ENTRIES = 512;/parameter int unsigned PC_ENTRIES = 32;/
s/parameter int unsigned NP_ENTRIES = 256;/parameter int unsigned NP_ENTRIES = 16;/
s/parameter int unsigned PAY_LINES = 512;/parameter int unsigned PAY_LINES = 32;/
