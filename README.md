# Etsch-AM

Etsch-AM is an associative-memory track finder and fitter for one sector of a
collider tracking trigger, written in SystemVerilog. Six stub links feed a
data organizer and 16 pattern banks of 16,384 ternary six-layer patterns in
all. Matched roads are encoded, expanded into stub combinations, fitted by
four linear fitters, cleaned of duplicates and sent out with one trailer per
event, at a fixed latency after the event's opening. The block runs on one
360 MHz clock, accepts one event every 144 cycles and answers within 600
cycles.

```
 stub links x6 (AXI4-Stream, 32 bit)                     loader (128 bit)  AXI4-Lite
      |                                                        |              |
  link_rx x6 -> ssid_map -> data_org ---- broadcast ----> am_bank x16        cfg
                               |  stub store, lists            |
                               |                           road_enc
                               +--- head and stub reads ---> comb (lanes)
                                                               |
                                             fit x4 -> dup -> out -> tracks (AXI4-Stream, 64 bit)
  evt_mgr: eight event slots, header rules, snapshots, deadlines, status
```

## Features

- Six 32-bit layer streams with framing, event-ID, count and CRC-32 checks,
  a 128-stub cap per layer and event, and one error class per fault.
- Module-map superstrips with variable widths, sector window, hot-strip mask
  and duplicate-stub removal.
- Per-layer stub store with per-superstrip lists (eight stubs per superstrip
  and event) and eight event buffers.
- 16,384 patterns of six 12-bit ternary words, programmable 6/6, 5/6 or 4/6
  majority, dead-layer and bank masks, double-buffered match flags.
- Zero-suppressed multi-level priority encoder, two roads per cycle in road-ID
  order, 256 roads per event.
- Combinations with one-layer-left-out rescue, 16 per road and 512 per event,
  on four lanes.
- Four linearized fitters (seven constant sets, 18-bit saturating outputs,
  chi-square cut), duplicate removal with a 64-track cap.
- Eight events in flight, header resynchronization, stage deadlines, soft
  flush, shadowed thresholds that switch at event boundaries.
- AXI4-Lite registers, a loader with readback, error and occupancy counters.

The small build for outer sectors has 2 banks, two lanes and fitters, and a
cap of 256 combinations, with the same ports and latency.

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, one module per file, and the file lists (`eam.f`, `build_large.f`, `build_small.f`) |
| `dv/` | unit testbenches (`dv/unit/`), the top-level testbench and reference model (`dv/tb/`), test inputs (`dv/tests/`) and the test manifest |
| `doc/` | specification (`interface.rst`), microarchitecture, design review, known issues |
| `sw/` | register header |
| `syn/` | timing constraints |
| `tools/` | tool-specific commands, versions and which tool runs each step |

## Build and test

```
make lint test elab
```

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers with reasons in `rtl/lint_waivers.vlt` and the Makefile |
| `make test` | every unit and top-level test of `dv/tests.list` in the simulator and in Verilator, on fixed seeds |
| `make elab` | synthesis reads both builds and refuses latches, combinational loops, undriven and multiply driven nets |
| `make mutants` | the 30 planted faults of `dv/mutants/mutants.tsv`, each in a copy of the RTL against its test |
| `make formal` | SymbiYosys proofs of event-slot ownership and road order at small sizes (`formal/`) |
| `make coverage` | line and branch coverage of the RTL in Verilator over every test, and the testbench's cover points |
| `make synth` | synthesis and timing at the slow corner, unit by unit at large-build size and the whole small build |
| `make physics` | the NumPy toy tracker: bank training, fit constants by principal components, efficiency and fit agreement |

`.ci/run` installs what the checks need and runs lint, test, elab, mutants, formal and
coverage. The tools, their versions and which one runs each step are listed in
`tools/README.rst`.

## Results

| figure | target | measured | by |
|---|---|---|---|
| trailer time after the opening, one event per 144 cycles at every cap, both builds | 576, within 600 of the last input trailer | exactly 576, no late or deadline bit | `make test` (`top_caps_stream`, `top_caps_large`) |
| roads, combinations, fit words, records and trailers against the reference model | bit-exact | bit-exact in every passing top-level test | `make test` |
| stub input backpressure | never | never (checked in every top-level test) | `make test` |
| road output rate | 2 roads per cycle | 256 roads in 128 consecutive cycles | `make test` (`road_enc`) |
| comb cycles per event, review cases of heavy and light roads, in a stream | 144 | 144.0 for both | `make test` (`comb_throughput`) |
| RTL line and branch coverage | 90% | 99.7% of lines, 99.2% of branches | `make coverage` |
| planted faults caught | 30, at most 2 waived | 25 caught, 1 proved equivalent by eqy, 2 waived as equivalent, 2 argued equivalent and listed | `make mutants` |
| event-slot ownership and road order | proved | event manager proved unbounded; road encoder bounded at 28 cycles on 2 banks of 32 patterns | `make formal` |
| clock at the slow corner, per unit at large-build size | 2,777 ps | not yet run at 2,777 ps (at 2,780 ps every unit met it) | `make synth` |
| clock at the slow corner, whole small build | 2,777 ps | not yet run at 2,777 ps (at 2,780 ps 88 ps of slack by the synthesis estimate) | `make synth` |
| tracks covered by the bank found, 40 noise stubs per layer, one layer dropped, 5/6 | 95% | 97.7% | `make physics` |
| fitted parameters within one output LSB of a float64 fit | 99.9%, none past 2 LSB | 100%, largest 0.69 LSB | `make physics` |

The physics figures come from a NumPy model of the block's rules on a toy geometry
(`doc/physics.rst`), not from the RTL. Layout is not built yet. Known issues, missed
targets and weaknesses are listed in `doc/known_issues.rst`.
