# Layout runs

Every attempt of `make pnr-unit-<unit>-<build>` with `PNR_CORES=4`, one at a
time on the shared 8-core machine, checked with `scripts/pnr_check.py`.
Slacks are in ps as WC / BC, and the earliest register clock is at BC on the
extracted parasitics. Time is the flow's wall clock, without the report.

| unit | build | revision | cells | die (um) | unrouted nets | router DRC violations | setup (ps) | hold (ps) | recovery (ps) | removal (ps) | earliest clock BC (ps) | time (s) | check |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `gl_ld_pipe` | small | 2454e7a | 7,328 | 47.9 x 47.9 | 0 | 0 | +350.9 / +630.3 | +47.9 / +35.1 | +1633.1 / +1738.3 | +38.4 / +28.9 | 61.3 | 1,515 | passes |
| `gl_data_arr` | small | 2454e7a | 12,807 | 175.9 x 175.9 | 0 | 0 | +293.8 / +690.2 | +81.5 / +11.8 | +1578.3 / +1707.0 | +66.6 / +30.2 | 115.5 | 1,979 | passes |
| `gl_st_buf` | small | a7ac6c5 | 43,445 | 118.5 x 118.5 | 0 | 0 | +11.6 / +469.1 | +28.2 / +27.6 | +424.6 / +1147.9 | +45.5 / +35.5 | | 8,262 | passes that revision's check |
| `gl_tag_arr` | small | 2454e7a | | 182.7 x 182.7 | | | | | | | | 3,529 | no report |
| `gl_amo` | small | 499c5ea | 4,744 | 40.6 x 40.6 | 0 | 0 | +616.7 / +848.3 | +52.6 / +38.4 | +1494.9 / +1677.6 | +33.8 / +31.7 | 66.7 | 973 | passes |
| `gl_st_buf` | small | 1a6db7d | | | | | | | | | | | not finished |
| `gl_fab` | small | 1b48a8f | 17,099 | 78.5 x 78.5 | 0 | 0 | +477.8 / +776.6 | +26.9 / +23.7 | +1453.5 / +1648.6 | +21.0 / +21.9 | 91.7 | 1,665 | passes |
| `gl_mshr` | small | 2488bf1 | | 116.0 x 116.0 | | | | | | | | 3,358 | not finished |
| `gl_mshr` | small | 2488bf1 | 40,893 | 116.0 x 116.0 | 0 | 0 | +57.1 / +591.4 | +10.7 / +16.6 | +1354.2 / +1586.1 | +15.2 / +18.9 | 125.5 | 7,170 | passes |

Notes
- `gl_ld_pipe` small: the pin chosen after clock tree synthesis was 2.8 ps
  after the earliest register on the extracted parasitics, so the report
  measured the ports from the earliest.
- `gl_data_arr` small: clock tree synthesis inserted 2,236 hold buffers for
  617 endpoints (write data of the bank macros, worst -68.6 ps before repair), measured from the first register by name. Global routing found
  no hold violation after the ports were measured from the earliest
  register. The macros count as registers and reach their clock at 120 to
  175 ps at BC.
- `gl_tag_arr` small: clock tree synthesis and global routing passed (one
  and two hold buffers). Detailed routing was ended by the kernel's
  out-of-memory killer twice, at 20.1 GB with four threads and, resumed from
  global routing, at 16.1 GB with two threads while other jobs compiled on
  the machine. The time is both parts together.
- `gl_amo` small: two cores, beside the `gl_st_buf` layout and both
  builds' synthesis.
- `gl_st_buf` small: still in detailed routing (its second optimization
  iteration, 13.8 GB, 11,565 violations after the first) when the figures
  were taken for the README, and stopped there.
- `gl_fab` small: three cores, beside a CI run and a top-level test run. Its
  unit RTL is that of the delivered revision 2488bf1.
- `gl_st_buf` small on a7ac6c5: port delays from the first register by
  name, under that revision's check, which had no test of the port
  reference and no earliest register column.
- Worst hold slack from a data input at BC, from each passing unit's
  report: +35.1 ps (`gl_ld_pipe`), +11.8 ps (`gl_data_arr`), +40.1 ps
  (`gl_amo`), +23.7 ps (`gl_fab`) and +16.6 ps (`gl_mshr`).
- `gl_mshr` small on 2488bf1: floorplan at 40% utilization, placement,
  clock tree synthesis and global routing passed, each with no setup or
  hold violation to repair. Detailed routing left 15,338 violations after
  its first pass and 2,912 after the first optimization iteration, and the
  kernel's out-of-memory killer ended it in the second iteration at 14.0 GB
  with four threads, beside a CI run. The time is the whole flow up to then.
  Resumed from global routing with four threads, first beside the rest of
  that CI run and then alone, detailed routing went from 15,338 violations
  to none, and the layout passes. Its time is both parts together (3,358 s
  and 3,812 s).
