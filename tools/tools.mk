# simulator
# The scripts under dv/ read these two from the environment. A compile check
# stands for the build, because a run compiles into the cache folder on first
# use and later runs of the same bench load the image kept there.
SIM_BUILD = poppy sim --lint-only -f {filelist} --top {top} {params}
SIM_RUN = poppy sim --cache {build} -f {filelist} --top {top} {params} --seed {seed} {args}
export SIM_BUILD SIM_RUN

# elaboration check of synthesis
ELAB_CMD = gatesyn lint --rules chip --no-latches --top $(TOP)
