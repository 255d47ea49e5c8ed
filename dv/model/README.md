# Reference model

Bit-exact C model of the decoder and encoder, written from the decoding
algorithm chapter, with a floating-point model beside it.
