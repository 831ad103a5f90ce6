#!/usr/bin/env bash
# =============================================================================
# cores.sh : number of cores the jobs may use
# =============================================================================
# nproc follows the CPU affinity but not a CPU quota. A container held to two
# CPUs on a larger host would otherwise start one job per host core, and the
# tests would then run so slowly that they reach their time-outs.
cores=$(nproc)

# Quota and period of cgroup v2, else of cgroup v1
quota=""
period=""
if [ -r /sys/fs/cgroup/cpu.max ]; then
  read -r quota period </sys/fs/cgroup/cpu.max
elif [ -r /sys/fs/cgroup/cpu/cpu.cfs_quota_us ] && [ -r /sys/fs/cgroup/cpu/cpu.cfs_period_us ]; then
  quota=$(cat /sys/fs/cgroup/cpu/cpu.cfs_quota_us)
  period=$(cat /sys/fs/cgroup/cpu/cpu.cfs_period_us)
fi

# No quota reads as "max" (v2) or -1 (v1). A part of a CPU counts as one.
if [[ $quota =~ ^[0-9]+$ ]] && [[ $period =~ ^[0-9]+$ ]] && [ "$period" -gt 0 ]; then
  limit=$(( (quota + period - 1) / period ))
  [ "$limit" -ge 1 ] || limit=1
  [ "$limit" -lt "$cores" ] && cores=$limit
fi
echo "$cores"
