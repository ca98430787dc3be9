// Scintillator pulse templates and the weight recipe of the template fit
#pragma once

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <vector>

#include "fit_model.h"

namespace fit {

struct Shape {
  double rise = 1.0;
  double fast = 3.0;
  double slow = 40.0;
  double slow_fraction = 0.05;
};

inline Shape gamma_shape() { return Shape{1.0, 3.0, 40.0, 0.05}; }
inline Shape neutron_shape() { return Shape{1.0, 3.0, 40.0, 0.25}; }

// A pulse of unit peak as a function of time after its own CFD crossing
class Template {
 public:
  Template(const Shape& shape, int fraction, int delay) : shape_(shape) {
    double top = 0.0;
    for (double x = 0.0; x < 20.0; x += 0.001) top = std::max(top, raw(x));
    peak_ = top;

    // First rise of 64 p(x - D) - F p(x) through zero, then bisection
    auto cfd = [&](double x) { return 64.0 * raw(x - delay) - fraction * raw(x); };
    double low = 0.001;
    double high = low;
    while (cfd(high) < 0.0) {
      low = high;
      high += 0.01;
    }
    for (int step = 0; step < 60; ++step) {
      const double middle = 0.5 * (low + high);
      (cfd(middle) < 0.0 ? low : high) = middle;
    }
    crossing_ = high;
  }

  double at(double x) const { return raw(x + crossing_) / peak_; }
  double crossing() const { return crossing_; }

 private:
  double raw(double x) const {
    if (x <= 0.0) return 0.0;
    const double fast = (1.0 - shape_.slow_fraction) * std::exp(-x / shape_.fast);
    const double slow = shape_.slow_fraction * std::exp(-x / shape_.slow);
    return (fast + slow) * (1.0 - std::exp(-x / shape_.rise));
  }

  Shape shape_;
  double peak_ = 1.0;
  double crossing_ = 0.0;
};

inline int32_t weight_of(double unit) {
  const double scaled = std::round(unit * 32768.0);  // halves away from zero
  return static_cast<int32_t>(std::max(-32768.0, std::min(32767.0, scaled)));
}

// Weight words of two sampled templates, made orthonormal with g first
inline std::vector<uint32_t> weights_of(const std::vector<double>& g,
                                        const std::vector<double>& n) {
  double norm = 0.0;
  for (double v : g) norm += v * v;
  norm = std::sqrt(norm);
  std::vector<double> u1(g.size());
  double along = 0.0;
  for (std::size_t i = 0; i < g.size(); ++i) {
    u1[i] = g[i] / norm;
    along += n[i] * u1[i];
  }
  std::vector<double> v(g.size());
  double rest = 0.0;
  for (std::size_t i = 0; i < g.size(); ++i) {
    v[i] = n[i] - along * u1[i];
    rest += v[i] * v[i];
  }
  rest = std::sqrt(rest);
  std::vector<uint32_t> words(g.size());
  for (std::size_t i = 0; i < g.size(); ++i)
    words[i] = word_of(weight_of(u1[i]), weight_of(v[i] / rest));
  return words;
}

// The words of one phase for a window, sampled at the centre of the phase
inline std::vector<uint32_t> phase_weights(const Template& gamma, const Template& neutron,
                                           const Setting& window, int phase) {
  std::vector<double> g(static_cast<std::size_t>(window.length));
  std::vector<double> n(g.size());
  for (int i = 0; i < window.length; ++i) {
    const double x = window.start + i - (2.0 * phase + 1.0) / 8.0;
    g[static_cast<std::size_t>(i)] = gamma.at(x);
    n[static_cast<std::size_t>(i)] = neutron.at(x);
  }
  return weights_of(g, n);
}

}  // namespace fit
