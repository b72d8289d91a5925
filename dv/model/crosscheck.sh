#!/bin/sh
# Checks every array result of the crosscheck run against qn_ref.py
data=$1
ref=$2
status=0

for n in n16 n4; do
  d=$data/$n
  python3 "$ref" check conv_fwd "${d}_conv_fwd_x.npy" "${d}_conv_fwd_w.npy" "${d}_conv_fwd_out.npy" --pad 1 0 1 0 || status=1
  python3 "$ref" check conv_bwd "${d}_conv_bwd_e.npy" "${d}_conv_bwd_w.npy" "${d}_conv_bwd_out.npy" --pad 2 2 2 2 || status=1
  for cin in 5 2; do
    python3 "$ref" check conv_wgrad "${d}_wgrad${cin}_x.npy" "${d}_wgrad${cin}_e.npy" "${d}_wgrad${cin}_out.npy" \
      --pad 1 1 1 1 --init "${d}_wgrad${cin}_init.npy" || status=1
  done
  python3 "$ref" check fc_fwd "${d}_fc_fwd_w.npy" "${d}_fc_fwd_x.npy" "${d}_fc_fwd_out.npy" --init "${d}_fc_fwd_init.npy" || status=1
  python3 "$ref" check fc_bwd "${d}_fc_bwd_w.npy" "${d}_fc_bwd_e.npy" "${d}_fc_bwd_out.npy" || status=1
  python3 "$ref" check outer "${d}_outer_s.npy" "${d}_outer_x.npy" "${d}_outer_out.npy" --init "${d}_outer_init.npy" || status=1
  python3 "$ref" check bias_grad "${d}_bias_grad_a.npy" "${d}_bias_grad_a.npy" "${d}_bias_grad_out.npy" \
    --init "${d}_bias_grad_init.npy" || status=1
done

exit $status
