# wrapper, width, depth, address bits, macro, expected macro count
set tilings {
  {mdk_ram_sp 124 1024 10 fakeram_256x128 4}
  {mdk_ram_sp 124 64 6 fakeram_256x128 1}
  {mdk_ram_sp 238 1024 10 fakeram7_256x256 4}
  {mdk_ram_sp 68 4096 12 fakeram7_256x34 32}
  {mdk_ram_sp 77 4096 12 fakeram7_2048x39 4}
  {mdk_ram_sp 77 256 8 fakeram7_256x32 3}
  {mdk_ram_sp 64 64 6 fakeram7_64x256 1}
  {mdk_ram_sp 34 300 9 fakeram7_256x34 2}
  {mdk_ram_1r1w 288 256 8 fakeregfile_128x64 10}
  {mdk_ram_1r1w 288 64 6 fakeregfile_64x64 5}
  {mdk_ram_1r1w 128 256 8 fakeregfile_128x64 4}
  {mdk_ram_1r1w 64 256 8 fakeregfile_128x64 2}
  {mdk_ram_1r1w 90 64 6 fakeregfile_64x64 2}
  {mdk_ram_1r1w 127 16 4 fakeregfile_64x64 2}
}

set lib_dir $::env(MDK_PLATFORM_DIR)/lib/NLDM

foreach tiling $tilings {
  lassign $tiling wrapper width depth addr_w macro count
  yosys design -reset
  yosys read_liberty -lib $lib_dir/$macro.lib
  yosys read_slang -I rtl/include -D SYNTHESIS -D MDK_SYNTH_MACROS rtl/lib/$wrapper.v --top $wrapper \
    -G WIDTH=$width -G DEPTH=$depth -G ADDR_W=$addr_w -G MACRO=\"$macro\"
  yosys hierarchy -check -top $wrapper
  yosys proc
  yosys flatten
  yosys check -assert
  yosys select -assert-count $count t:$macro
  puts "$wrapper ${depth}x${width} on $macro: $count macros"
}
