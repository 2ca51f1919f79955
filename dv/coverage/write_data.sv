// Coverage data writer for the C++ top-level harness

// The harness never writes the coverage file, so this module is bound into
// mo_top for coverage builds and writes it when the harness calls final().
// A context still on the default file name is skipped, because the power-on
// sweep builds models in contexts of its own without arguments and these
// would leave coverage.dat in the working folder.
module mo_coverage_write;
  final
    $c(
      "if (vlSymsp->_vm_contextp__->coverageFilename() != \"coverage.dat\")",
      " vlSymsp->_vm_contextp__->coveragep()->write();"
    );
endmodule

bind mo_top mo_coverage_write u_coverage_write ();
