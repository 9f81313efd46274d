// =============================================================================
// elab.f : read_slang options for the elaboration check
// =============================================================================

// The LLR request crossbars unroll past the default limit of 4000
--unroll-limit=65536

// PDK macros are kept as black boxes, as synthesis sees them
--blackboxed-module fakeram7_128x64
--blackboxed-module fakeram7_2048x39
--blackboxed-module fakeram7_256x256
--blackboxed-module fakeram7_256x32
--blackboxed-module fakeram7_256x34
--blackboxed-module fakeram7_64x21
--blackboxed-module fakeram7_64x25
--blackboxed-module fakeram7_64x256
--blackboxed-module fakeram7_64x28
--blackboxed-module fakeram_256x128
--blackboxed-module fakeram_256x64
--blackboxed-module fakeram_32x46
--blackboxed-module fakeram_512x8
--blackboxed-module fakeram_64x20
--blackboxed-module fakeram_64x22
--blackboxed-module fakeregfile_128x64
--blackboxed-module fakeregfile_32x46
--blackboxed-module fakeregfile_64x64
