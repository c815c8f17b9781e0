#!/usr/bin/env bash
# =============================================================================
# build_leaders.sh : first test of each distinct bench build
# =============================================================================
# usage: dv/build_leaders.sh MANIFEST...
# The top-level benches come first, then the store, loop, tracking and cluster
# benches, then the others in the order given.
set -u
for manifest in "$@"; do
  (
    TOP= BUILD=large FLISTS= SRCS= INCDIRS= CSRCS= VFLAGS=
    # shellcheck disable=SC1090
    . "$manifest" > /dev/null 2>&1
    case $TOP in
      tb_e2e | tb_sn_top | tb_top_acq | tb_top) rank=0 ;;
      tb_sn_chan | tb_loops | tb_sn_trk | tb_cluster) rank=1 ;;
      *) rank=2 ;;
    esac
    key="$TOP|$BUILD|$FLISTS|$SRCS|$INCDIRS|$CSRCS|$VFLAGS"
    printf '%s\t%s\t%s\n' "$rank" "${key//[$'\n\t']/ }" "$(basename "$manifest" .test)"
  )
done | sort -s -t "$(printf '\t')" -k1,1n | awk -F '\t' '!seen[$2]++ { print $3 }'
