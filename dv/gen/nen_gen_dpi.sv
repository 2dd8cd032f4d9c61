package nen_gen_dpi;

  import "DPI-C" function chandle nen_gen_dpi_open(input string args);
  import "DPI-C" function byte unsigned nen_gen_dpi_next(input chandle generator);
  import "DPI-C" function void nen_gen_dpi_close(input chandle generator);
  import "DPI-C" function real nen_gen_dpi_code_phase(input chandle generator, input int signal,
                                                       input longint sample);
  import "DPI-C" function real nen_gen_dpi_carrier_phase(input chandle generator, input int signal,
                                                          input longint sample);

endpackage
