Known issues
============

Each line is a test that fails, a target that is missed or not yet measured,
or a feature that is not built yet, with its reason.

=======================================  ====================================================================
item                                     reason
=======================================  ====================================================================
encoder not built                        ``ekt_encoder`` and its ports are specified but not in the RTL yet
make power not built                     the clock-enable duty target (40%) has not been measured on the RTL
throughput not measured                  the 560-cycle frame interval target needs the NENG=4, MPAR=8
                                         throughput test, which is not written yet
coverage, formal, synthesis and layout   make coverage, make formal, make synth and make pnr are not written
                                         yet, so none of them was run
=======================================  ====================================================================
