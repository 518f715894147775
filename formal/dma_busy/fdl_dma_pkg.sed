# Tables of 8 writes, 32 parked lines and 8 reads, and the limits of one function within them
s/parameter int unsigned DMA_WRITE_ENTRIES = 128;/parameter int unsigned DMA_WRITE_ENTRIES = 8;/
s/parameter int unsigned DMA_PARK_LINES = 512;/parameter int unsigned DMA_PARK_LINES = 32;/
s/parameter int unsigned DMA_PARK_BURST_BLOCKS = 8;/parameter int unsigned DMA_PARK_BURST_BLOCKS = 2;/
s/parameter int unsigned DMA_WRITE_FUNC_ENTRIES = 64;/parameter int unsigned DMA_WRITE_FUNC_ENTRIES = 4;/
s/parameter int unsigned DMA_WRITE_FUNC_BLOCKS = 80;/parameter int unsigned DMA_WRITE_FUNC_BLOCKS = 5;/
s/parameter int unsigned DMA_READ_ENTRIES = 128;/parameter int unsigned DMA_READ_ENTRIES = 8;/
s/parameter int unsigned DMA_READ_FUNC_ENTRIES = 48;/parameter int unsigned DMA_READ_FUNC_ENTRIES = 4;/
s/parameter int unsigned DMA_READ_FUNC_TAGS = 256;/parameter int unsigned DMA_READ_FUNC_TAGS = 32;/
