# Reference model

Bit-exact C model of the decoder and encoder for the square and the
three-dimensional codes, written from the decoding algorithm chapter, with a
floating-point model beside it.
