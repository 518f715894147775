// Transmit store isolation, flit placement and function status
